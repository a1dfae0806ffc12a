// =============================================================================
// opd_cmd_queue.sv : read and write queues with CAM hazards
// =============================================================================

module opd_cmd_queue
  import opd_pkg::*;
#(
    parameter int unsigned RdqEntries = RdqDepth,
    parameter int unsigned WrqEntries = WrqDepth,
    // Ranks whose candidate groups are built, below MaxRanks only in layout
    parameter int unsigned Ranks      = MaxRanks
) (
    input logic     clk_i,
    // The assertions use the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input opd_cfg_t cfg_i,

    // Insertion from the port arbiter
    input  logic                        rq_ins_valid_i,
    input  opd_rq_ins_t                 rq_ins_i,
    input  opd_rd_lend_t [NumPorts-1:0] rd_lend_i,
    input  logic                        wq_ins_valid_i,
    input  opd_wq_ins_t                 wq_ins_i,
    output logic         [   QIdxW-1:0] wq_ins_idx_o,
    output logic         [     QIdxW:0] rq_free_o,
    output logic         [     QIdxW:0] wq_free_o,

    // Bank state and the pick of this cycle
    input  opd_rows_t       rows_i,
    input  opd_ready_t      ready_i,
    input  opd_bundle_t     pick_i,
    input  opd_sched_ctl_t  ctl_i,
    output opd_sched_cand_t cand_o,

    // Write data path events
    input opd_widx_t merge_done_i,
    input opd_widx_t wdb_read_done_i,
    input logic      retire_hold_i,
    input logic      replay_busy_i,

    // Rank activity for refresh and power states
    output logic [MaxRanks-1:0] rank_pending_o,
    output logic                urgent_pending_o
);

  // ===========================================================================
  // Configuration copy
  // ===========================================================================

  // Only the aging thresholds and the replay window are used
  // verilator lint_off UNUSEDSIGNAL
  opd_cfg_t cfg_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= opd_regs_pkg::CfgReset;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================

  logic [3:0][AgeW-1:0] age_thr_q;
  logic [3:0]           urgent_first_q;
  logic [3:0]           read_first_q;
  logic [7:0]           alert_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_thr_q      <= '1;
      urgent_first_q <= '0;
      read_first_q   <= '0;
      alert_window_q <= '0;
    end else begin
      age_thr_q[AgeClsUrgent] <= cfg_q.age.urgent;
      age_thr_q[AgeClsRead]   <= cfg_q.age.read;
      age_thr_q[AgeClsWrite]  <= cfg_q.age.write;
      age_thr_q[AgeClsScrub]  <= cfg_q.age.scrub;
      for (int c = 0; c < 4; c++) begin
        urgent_first_q[c] <= age_thr_q[AgeClsUrgent] < age_thr_q[c];
        read_first_q[c]   <= age_thr_q[AgeClsRead] < age_thr_q[c];
      end
      alert_window_q <= cfg_q.feat.alert_window;
    end
  end

  // ===========================================================================
  // Row hit of new entries
  // ===========================================================================

  // The stored bit also applies the commands picked in this cycle. The
  // candidate fill uses the open-row table alone to keep that path short, and
  // a stale fill is rejected by the readiness of the next cycle.
  logic rq_hit_fill;
  logic rq_hit;
  logic wq_hit_fill;
  logic wq_hit;

  assign rq_hit_fill = rows_i.open[bank_index(
      rq_ins_i.daddr
  )] && (rows_i.row[bank_index(
      rq_ins_i.daddr
  )] == rq_ins_i.daddr.row);
  assign rq_hit = row_hit_next(rq_ins_i.daddr, rq_hit_fill, pick_i);
  assign wq_hit_fill = rows_i.open[bank_index(
      wq_ins_i.daddr
  )] && (rows_i.row[bank_index(
      wq_ins_i.daddr
  )] == wq_ins_i.daddr.row);
  assign wq_hit = row_hit_next(wq_ins_i.daddr, wq_hit_fill, pick_i);

  // ===========================================================================
  // Queues
  // ===========================================================================

  logic                      rq_pend_valid;
  opd_cls_e                  rq_pend_cls;
  logic                      rq_pend_rar;
  logic                      wq_pend_valid;
  opd_daddr_t                wq_pend_daddr;
  logic                      war_valid;
  logic       [   QIdxW-1:0] war_idx;
  logic                      rprobe_valid;
  logic                      fwd_found;
  logic       [   QIdxW-1:0] fwd_idx;
  logic                      fwd_ready;
  logic                      cam_fwd;
  opd_widx_t                 chain_lend;

  logic                      rd_any;
  opd_prio_e                 rd_prio;
  logic       [NumBanks-1:0] rd_urgent_bank;
  logic       [MaxRanks-1:0] rd_urgent_act;
  logic       [MaxRanks-1:0] rd_urgent_rd;
  logic       [NumBanks-1:0] rd_hit_one;
  logic       [NumBanks-1:0] rd_hit_two;
  logic       [NumBanks-1:0] rd_hit_elig;
  opd_prio_e  [NumBanks-1:0] rd_hit_prio;
  logic       [NumBanks-1:0] rd_miss_bank;
  opd_prio_e  [NumBanks-1:0] rd_miss_prio;
  logic                      wr_any;
  opd_prio_e                 wr_prio;
  logic                      rmw_any;
  opd_prio_e                 rmw_prio;
  logic       [     QIdxW:0] wr_pending;
  logic       [NumBanks-1:0] wq_urgent_bank;
  logic       [MaxRanks-1:0] wq_urgent_act;
  logic       [MaxRanks-1:0] wq_urgent_rd;
  logic       [NumBanks-1:0] wq_hit_wr;
  logic       [NumBanks-1:0] wq_hit_rmw;
  logic       [NumBanks-1:0] wq_hit_one;
  logic       [NumBanks-1:0] wq_hit_two;
  opd_prio_e  [NumBanks-1:0] wq_hit_wr_prio;
  opd_prio_e  [NumBanks-1:0] wq_hit_rmw_prio;
  logic       [NumBanks-1:0] wq_miss_wr;
  logic       [NumBanks-1:0] wq_miss_rmw;
  opd_prio_e  [NumBanks-1:0] wq_miss_wr_prio;
  opd_prio_e  [NumBanks-1:0] wq_miss_rmw_prio;
  logic       [MaxRanks-1:0] rd_rank_busy;
  logic       [MaxRanks-1:0] wq_rank_busy;
  logic                      rd_urgent_any;
  logic                      wq_urgent_any;

  // Scrub reads never forward
  assign rprobe_valid = rq_pend_valid && (rq_pend_cls != ClsScrub);
  assign cam_fwd      = rprobe_valid && fwd_found;

  opd_rd_queue #(
      .Depth(RdqEntries),
      .Ranks(Ranks)
  ) u_rd_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .age_thr_i       (age_thr_q),
      .urgent_first_i  (urgent_first_q),
      .ins_valid_i     (rq_ins_valid_i),
      .ins_i           (rq_ins_i),
      .lend_i          (rd_lend_i),
      .ins_hit_i       (rq_hit),
      .ins_hit_fill_i  (rq_hit_fill),
      .free_o          (rq_free_o),
      .pend_valid_o    (rq_pend_valid),
      .pend_cls_o      (rq_pend_cls),
      .pend_rar_o      (rq_pend_rar),
      .cam_fwd_i       (cam_fwd),
      .cam_fwd_idx_i   (fwd_idx),
      .cam_fwd_ready_i (fwd_ready),
      .wprobe_valid_i  (wq_pend_valid),
      .wprobe_daddr_i  (wq_pend_daddr),
      .war_valid_o     (war_valid),
      .war_idx_o       (war_idx),
      .chain_lend_o    (chain_lend),
      .ready_i         (ready_i),
      .pick_i          (pick_i),
      .ctl_i           (ctl_i),
      .merge_done_i    (merge_done_i),
      .wq_alloc_valid_i(wq_ins_valid_i),
      .wq_alloc_idx_i  (wq_ins_idx_o),
      .cas_o           (cand_o.rd_cas),
      .miss_o          (cand_o.rd_miss),
      .fwd_o           (cand_o.fwd),
      .any_o           (rd_any),
      .prio_o          (rd_prio),
      .urgent_bank_o   (rd_urgent_bank),
      .urgent_act_o    (rd_urgent_act),
      .urgent_rd_o     (rd_urgent_rd),
      .hit_one_o       (rd_hit_one),
      .hit_two_o       (rd_hit_two),
      .hit_elig_o      (rd_hit_elig),
      .hit_prio_o      (rd_hit_prio),
      .miss_bank_o     (rd_miss_bank),
      .miss_prio_o     (rd_miss_prio),
      .rank_busy_o     (rd_rank_busy),
      .urgent_any_o    (rd_urgent_any)
  );

  opd_wr_queue #(
      .Depth(WrqEntries),
      .Ranks(Ranks)
  ) u_wr_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .age_thr_i      (age_thr_q),
      .urgent_first_i (urgent_first_q),
      .read_first_i   (read_first_q),
      .alert_window_i (alert_window_q),
      .ins_valid_i    (wq_ins_valid_i),
      .ins_i          (wq_ins_i),
      .ins_hit_i      (wq_hit),
      .ins_idx_o      (wq_ins_idx_o),
      .free_o         (wq_free_o),
      .pending_o      (wr_pending),
      .pend_valid_o   (wq_pend_valid),
      .pend_daddr_o   (wq_pend_daddr),
      .war_valid_i    (war_valid),
      .war_idx_i      (war_idx),
      .rd_ins_daddr_i (rq_ins_i.daddr),
      .rprobe_valid_i (rprobe_valid),
      .rprobe_cls_i   (rq_pend_cls),
      .fwd_found_o    (fwd_found),
      .fwd_idx_o      (fwd_idx),
      .fwd_ready_o    (fwd_ready),
      .chain_lend_i   (chain_lend),
      .ready_i        (ready_i),
      .pick_i         (pick_i),
      .ctl_i          (ctl_i),
      .merge_done_i   (merge_done_i),
      .wdb_read_done_i(wdb_read_done_i),
      .retire_hold_i  (retire_hold_i),
      .replay_busy_i  (replay_busy_i),
      .wr_cas_o       (cand_o.wr_cas),
      .rmw_cas_o      (cand_o.rmw_cas),
      .miss_o         (cand_o.wq_miss),
      .wr_any_o       (wr_any),
      .wr_prio_o      (wr_prio),
      .rmw_any_o      (rmw_any),
      .rmw_prio_o     (rmw_prio),
      .urgent_bank_o  (wq_urgent_bank),
      .urgent_act_o   (wq_urgent_act),
      .urgent_rd_o    (wq_urgent_rd),
      .hit_wr_o       (wq_hit_wr),
      .hit_rmw_o      (wq_hit_rmw),
      .hit_one_o      (wq_hit_one),
      .hit_two_o      (wq_hit_two),
      .hit_wr_prio_o  (wq_hit_wr_prio),
      .hit_rmw_prio_o (wq_hit_rmw_prio),
      .miss_wr_o      (wq_miss_wr),
      .miss_rmw_o     (wq_miss_rmw),
      .miss_wr_prio_o (wq_miss_wr_prio),
      .miss_rmw_prio_o(wq_miss_rmw_prio),
      .rank_busy_o    (wq_rank_busy),
      .urgent_any_o   (wq_urgent_any)
  );

  // ===========================================================================
  // Summary to the scheduler
  // ===========================================================================

  // A CAS picked for the fresh read is cancelled when its CAM finds a write
  // to forward from or an older read of the same line.
  assign cand_o.cancel      = rq_pend_valid && (cam_fwd || rq_pend_rar);

  assign cand_o.rd_any      = rd_any || rmw_any;
  assign cand_o.rd_prio     = (rd_prio > rmw_prio) ? rd_prio : rmw_prio;
  assign cand_o.wr_any      = wr_any;
  assign cand_o.wr_prio     = wr_prio;
  assign cand_o.wr_pending  = wr_pending;
  assign cand_o.urgent_bank = rd_urgent_bank | wq_urgent_bank;
  assign cand_o.urgent_act  = rd_urgent_act | wq_urgent_act;
  assign cand_o.urgent_rd   = rd_urgent_rd | wq_urgent_rd;
  assign cand_o.hit_rd      = rd_hit_elig | wq_hit_rmw;
  assign cand_o.hit_wr      = wq_hit_wr;
  assign cand_o.hit_shared  = rd_hit_two | wq_hit_two | (rd_hit_one & wq_hit_one);
  assign cand_o.hit_any     = rd_hit_one | wq_hit_one;

  // RMW reads count in the read direction
  opd_prio_e [NumBanks-1:0] hit_rd_prio;
  opd_prio_e [NumBanks-1:0] miss_rd_prio;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      hit_rd_prio[b] = (rd_hit_prio[b] > wq_hit_rmw_prio[b]) ? rd_hit_prio[b] : wq_hit_rmw_prio[b];
      miss_rd_prio[b] = (rd_miss_prio[b] > wq_miss_rmw_prio[b]) ? rd_miss_prio[b] :
                                                                   wq_miss_rmw_prio[b];
    end
  end

  assign cand_o.hit_rd_prio  = hit_rd_prio;
  assign cand_o.hit_wr_prio  = wq_hit_wr_prio;

  // The miss summaries feed the direction rules of both scheduler picks, so
  // the RMW merge is registered here rather than added to those paths. The
  // summaries are then two cycles old, and the scheduler compares the fresh
  // read and write miss candidates of a group directly.
  logic      [NumBanks-1:0] miss_rd_bank_q;
  logic      [NumBanks-1:0] miss_wr_bank_q;
  opd_prio_e [NumBanks-1:0] miss_rd_prio_q;
  opd_prio_e [NumBanks-1:0] miss_wr_prio_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_rd_bank_q <= '0;
      miss_wr_bank_q <= '0;
      miss_rd_prio_q <= {NumBanks{PrioNormal}};
      miss_wr_prio_q <= {NumBanks{PrioNormal}};
    end else begin
      miss_rd_bank_q <= rd_miss_bank | wq_miss_rmw;
      miss_wr_bank_q <= wq_miss_wr;
      miss_rd_prio_q <= miss_rd_prio;
      miss_wr_prio_q <= wq_miss_wr_prio;
    end
  end

  assign cand_o.miss_rd_bank = miss_rd_bank_q;
  assign cand_o.miss_wr_bank = miss_wr_bank_q;
  assign cand_o.miss_rd_prio = miss_rd_prio_q;
  assign cand_o.miss_wr_prio = miss_wr_prio_q;

  assign rank_pending_o      = rd_rank_busy | wq_rank_busy;
  assign urgent_pending_o    = rd_urgent_any | wq_urgent_any;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_cancel_fresh_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_o.cancel |-> rq_pend_valid);

  a_scrub_never_forwards :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cam_fwd |-> (rq_pend_cls != ClsScrub));

  a_rq_free_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rq_free_o <= (QIdxW + 1)'(RdqEntries));

  a_wq_free_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wq_free_o <= (QIdxW + 1)'(WrqEntries));
`endif

endmodule
