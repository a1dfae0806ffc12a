// =============================================================================
// opd_top.sv : DDR4 controller top level
// =============================================================================

module opd_top
  import opd_pkg::*;
#(
    parameter type axi_req_t = opd_axi_req_t,
    parameter type axi_rsp_t = opd_axi_rsp_t,
    parameter type apb_req_t = opd_apb_req_t,
    parameter type apb_rsp_t = opd_apb_rsp_t,

    // Queue and buffer sizes, at most the package maxima
    parameter int unsigned RdqEntries = RdqDepth,
    parameter int unsigned WrqEntries = WrqDepth,
    parameter int unsigned RobEntries = RobDepth,
    parameter int unsigned ReadBursts = PortBursts
) (
    input logic clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // AXI4 slave ports
    input  axi_req_t [NumPorts-1:0] axi_req_i,
    output axi_rsp_t [NumPorts-1:0] axi_rsp_o,

    // APB4 register port
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    // DFI command
    output logic [DfiPhases-1:0][DfiAddrW-1:0] dfi_address_o,
    output logic [DfiPhases-1:0][     BgW-1:0] dfi_bg_o,
    output logic [DfiPhases-1:0][     BaW-1:0] dfi_ba_o,
    output logic [DfiPhases-1:0]               dfi_act_n_o,
    output logic [DfiPhases-1:0][MaxRanks-1:0] dfi_cs_n_o,
    output logic [DfiPhases-1:0][MaxRanks-1:0] dfi_cke_o,
    output logic [DfiPhases-1:0][MaxRanks-1:0] dfi_odt_o,
    output logic [DfiPhases-1:0]               dfi_reset_n_o,
    output logic [DfiPhases-1:0]               dfi_parity_in_o,
    input  logic [DfiPhases-1:0]               dfi_alert_n_i,

    // DFI write data
    output logic [DfiPhases-1:0]               dfi_wrdata_en_o,
    output logic [DfiPhases-1:0][DfiDataW-1:0] dfi_wrdata_o,
    output logic [DfiPhases-1:0][ DfiDbiW-1:0] dfi_wrdata_dbi_n_o,

    // DFI read data
    output logic [DfiPhases-1:0]               dfi_rddata_en_o,
    input  logic [DfiPhases-1:0]               dfi_rddata_valid_i,
    input  logic [DfiPhases-1:0][DfiDataW-1:0] dfi_rddata_i,
    input  logic [DfiPhases-1:0][ DfiDbiW-1:0] dfi_rddata_dbi_n_i,

    // DFI status, update and low power
    output logic       dfi_init_start_o,
    input  logic       dfi_init_complete_i,
    output logic       dfi_ctrlupd_req_o,
    input  logic       dfi_ctrlupd_ack_i,
    input  logic       dfi_phyupd_req_i,
    input  logic [1:0] dfi_phyupd_type_i,
    output logic       dfi_phyupd_ack_o,
    output logic       dfi_lp_ctrl_req_o,
    output logic [3:0] dfi_lp_ctrl_wakeup_o,
    input  logic       dfi_lp_ctrl_ack_i,

    // Interrupt
    output logic irq_o
);

  // ===========================================================================
  // Internal signals
  // ===========================================================================

  opd_cfg_t                                    cfg;
  logic                                        init_done;
  logic                                        init_busy;
  opd_mcmd_t                                   init_cmd;
  logic          [ MaxRanks-1:0]               init_cke;
  logic                                        init_reset_n;

  opd_mcmd_t     [NumMntSrc-1:0]               mnt_req;
  logic          [NumMntSrc-1:0]               mnt_gnt;
  logic          [NumMntSrc-1:0][MaxRanks-1:0] mnt_hold;
  logic          [ MaxRanks-1:0]               act_fence;
  logic                                        quiesce_req;
  logic                                        quiesce_ack;
  logic                                        upd_hold;
  logic                                        cmd_quiet;
  logic                                        ref_flush;
  logic                                        ref_clear;
  logic                                        data_idle;
  logic                                        quiesced;

  logic          [ NumPorts-1:0]               rd_line_valid;
  opd_rd_line_t  [ NumPorts-1:0]               rd_line;
  logic          [ NumPorts-1:0]               rd_line_ready;
  logic          [ NumPorts-1:0]               wr_line_valid;
  opd_wr_line_t  [ NumPorts-1:0]               wr_line;
  logic          [ NumPorts-1:0]               wr_line_ready;

  logic                                        rq_ins_valid;
  opd_rq_ins_t                                 rq_ins;
  logic                                        wq_ins_valid;
  opd_wq_ins_t                                 wq_ins;
  logic          [    LineW-1:0]               wq_ins_data;
  logic          [LineStrbW-1:0]               wq_ins_strb;
  logic          [    QIdxW-1:0]               wq_ins_idx;
  logic          [      QIdxW:0]               rq_free;
  logic          [      QIdxW:0]               wq_free;
  logic                                        wdb_stall;

  opd_bundle_t                                 pick;
  opd_pick_hot_t                               pick_hot;
  opd_bundle_t                                 issue;
  opd_ready_t                                  ready;
  opd_rows_t                                   rows;

  opd_rret_t                                   rret;
  opd_rret_t     [ NumPorts-1:0]               port_rret;
  logic                                        rret_next_valid;
  opd_rtag_t                                   rret_next;
  opd_rd_lend_t  [ NumPorts-1:0]               rd_lend;
  logic                                        fwd_valid;
  logic          [CodeLineW-1:0]               fwd_data;
  opd_widx_t                                   merge_done;
  logic                                        merge_pop;
  opd_widx_t                                   wdb_read_done;
  opd_ecc_evt_t                                ecc_evt;

  logic                                        alert_evt;
  logic                                        replay_busy;
  opd_bundle_t                                 replay_bundle;
  logic                                        retire_hold;
  logic                                        lost_mark;
  logic                                        replay_fatal;
  logic          [          5:0]               alert_lost;
  logic          [ MaxRanks-1:0]               alert_ranks;
  logic          [          3:0]               alert_count;
  opd_bundle_t                                 alert_first;
  logic          [ MaxRanks-1:0]               rank_sleep;

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                                        init_start;
  opd_mcmd_t                                   mrs_cmd;
  logic                                        mrs_cmd_valid;
  logic                                        mrs_cmd_done;
  logic                                        mrs_chan;
  logic                                        mrs_record;
  logic                                        mrs_switch;
  logic                                        rd_idle;

  opd_regs #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .cfg_o        (cfg),
      .init_start_o (init_start),
      .init_busy_i  (init_busy),
      .init_done_i  (init_done),
      .mrs_valid_o  (mrs_cmd_valid),
      .mrs_cmd_o    (mrs_cmd),
      .mrs_chan_o   (mrs_chan),
      .mrs_done_i   (mrs_cmd_done),
      .mrs_record_i (mrs_record),
      .mrs_switch_i (mrs_switch),
      .issue_i      (issue),
      .ecc_evt_i    (ecc_evt),
      .alert_i      (alert_evt),
      .fatal_i      (replay_fatal),
      .alert_lost_i (alert_lost),
      .alert_ranks_i(alert_ranks),
      .alert_count_i(alert_count),
      .alert_first_i(alert_first),
      .quiesced_i   (quiesced),
      .rank_sleep_i (rank_sleep),
      .irq_o        (irq_o)
  );

  // ===========================================================================
  // Initialization and mode registers
  // ===========================================================================

  opd_init_seq u_init_seq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .init_start_i       (init_start),
      .init_busy_o        (init_busy),
      .init_done_o        (init_done),
      .init_cmd_o         (init_cmd),
      .init_cke_o         (init_cke),
      .init_reset_n_o     (init_reset_n),
      .dfi_init_start_o   (dfi_init_start_o),
      .dfi_init_complete_i(dfi_init_complete_i),
      .mrs_valid_i        (mrs_cmd_valid),
      .mrs_cmd_i          (mrs_cmd),
      .mrs_chan_i         (mrs_chan),
      .mrs_done_o         (mrs_cmd_done),
      .mrs_record_o       (mrs_record),
      .mrs_switch_o       (mrs_switch),
      .mnt_req_o          (mnt_req[1]),
      .mnt_hold_o         (mnt_hold[1]),
      .mnt_gnt_i          (mnt_gnt[1]),
      .quiesce_req_o      (quiesce_req),
      .quiesce_ack_i      (quiesce_ack),
      .rd_idle_i          (rd_idle),
      .upd_hold_o         (upd_hold),
      .cmd_quiet_i        (cmd_quiet),
      .ref_flush_o        (ref_flush),
      .ref_clear_i        (ref_clear),
      .dfi_ctrlupd_req_o  (dfi_ctrlupd_req_o),
      .dfi_ctrlupd_ack_i  (dfi_ctrlupd_ack_i),
      .dfi_phyupd_req_i   (dfi_phyupd_req_i),
      .dfi_phyupd_type_i  (dfi_phyupd_type_i),
      .dfi_phyupd_ack_o   (dfi_phyupd_ack_o)
  );

  // ===========================================================================
  // Refresh, ZQ and power states
  // ===========================================================================

  logic [MaxRanks-1:0]      rank_pending;
  logic                     urgent_pending;
  logic [MaxRanks-1:0]      rank_self_refresh;
  // Postponed-refresh count is observed by the testbench only
  // verilator lint_off UNUSEDSIGNAL
  logic [MaxRanks-1:0][4:0] ref_postponed;
  // verilator lint_on UNUSEDSIGNAL
  logic                     ref_overrun;

  opd_maint u_maint (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg),
      .init_done_i         (init_done),
      .rank_pending_i      (rank_pending),
      .urgent_pending_i    (urgent_pending),
      .mrs_hold_i          (mnt_hold[1]),
      .ref_flush_i         (ref_flush),
      .ref_clear_o         (ref_clear),
      .lost_mark_i         (lost_mark),
      .replay_busy_i       (replay_busy),
      .mrs_req_i           (mnt_req[1]),
      .mrs_gnt_i           (mnt_gnt[1]),
      .mnt_req_o           (mnt_req[0]),
      .mnt_hold_o          (mnt_hold[0]),
      .act_fence_o         (act_fence),
      .mnt_gnt_i           (mnt_gnt[0]),
      .rank_sleep_o        (rank_sleep),
      .rank_self_refresh_o (rank_self_refresh),
      .ref_postponed_o     (ref_postponed),
      .ref_overrun_o       (ref_overrun),
      .dfi_lp_ctrl_req_o   (dfi_lp_ctrl_req_o),
      .dfi_lp_ctrl_wakeup_o(dfi_lp_ctrl_wakeup_o),
      .dfi_lp_ctrl_ack_i   (dfi_lp_ctrl_ack_i)
  );

  // ===========================================================================
  // Patrol scrubber
  // ===========================================================================

  logic                 scrub_valid;
  logic [LineAddrW-1:0] scrub_addr;
  logic                 scrub_ready;
  logic                 scrub_wr_valid;
  logic [LineAddrW-1:0] scrub_wr_addr;
  logic                 scrub_wr_ready;

  opd_scrub u_scrub (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .init_done_i        (init_done),
      .rank_self_refresh_i(rank_self_refresh),
      .scrub_valid_o      (scrub_valid),
      .scrub_addr_o       (scrub_addr),
      .scrub_ready_i      (scrub_ready),
      .rret_i             (rret),
      .scrub_wr_valid_o   (scrub_wr_valid),
      .scrub_wr_addr_o    (scrub_wr_addr),
      .scrub_wr_ready_i   (scrub_wr_ready)
  );

  // ===========================================================================
  // AXI ports
  // ===========================================================================

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    opd_axi_port #(
        .axi_req_t (axi_req_t),
        .axi_rsp_t (axi_rsp_t),
        .PortIdx   (p),
        .RobEntries(RobEntries),
        .ReadBursts(ReadBursts)
    ) u_port (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .cfg_i            (cfg),
        .init_done_i      (init_done),
        .axi_req_i        (axi_req_i[p]),
        .axi_rsp_o        (axi_rsp_o[p]),
        .rd_line_valid_o  (rd_line_valid[p]),
        .rd_line_o        (rd_line[p]),
        .rd_line_ready_i  (rd_line_ready[p]),
        .wr_line_valid_o  (wr_line_valid[p]),
        .wr_line_o        (wr_line[p]),
        .wr_line_ready_i  (wr_line_ready[p]),
        .rret_i           (port_rret[p]),
        .rret_next_valid_i(rret_next_valid),
        .rret_next_i      (rret_next),
        .rd_lend_o        (rd_lend[p])
    );
  end

  // ===========================================================================
  // Port arbiter and address map
  // ===========================================================================

  opd_port_arb #(
      .RdqEntries(RdqEntries),
      .WrqEntries(WrqEntries)
  ) u_port_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .rd_line_valid_i (rd_line_valid),
      .rd_line_i       (rd_line),
      .rd_line_ready_o (rd_line_ready),
      .wr_line_valid_i (wr_line_valid),
      .wr_line_i       (wr_line),
      .wr_line_ready_o (wr_line_ready),
      .scrub_valid_i   (scrub_valid),
      .scrub_addr_i    (scrub_addr),
      .scrub_ready_o   (scrub_ready),
      .scrub_wr_valid_i(scrub_wr_valid),
      .scrub_wr_addr_i (scrub_wr_addr),
      .scrub_wr_ready_o(scrub_wr_ready),
      .rq_free_i       (rq_free),
      .wq_free_i       (wq_free),
      .wdb_stall_i     (wdb_stall),
      .rq_ins_valid_o  (rq_ins_valid),
      .rq_ins_o        (rq_ins),
      .wq_ins_valid_o  (wq_ins_valid),
      .wq_ins_o        (wq_ins),
      .wq_ins_data_o   (wq_ins_data),
      .wq_ins_strb_o   (wq_ins_strb)
  );

  // ===========================================================================
  // Command queues
  // ===========================================================================

  // Queue-to-scheduler candidates use the types of the queue and scheduler section of opd_pkg
  opd_sched_cand_t sched_cand;
  opd_sched_ctl_t  sched_ctl;

  opd_cmd_queue #(
      .RdqEntries(RdqEntries),
      .WrqEntries(WrqEntries)
  ) u_cmd_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .rq_ins_valid_i  (rq_ins_valid),
      .rq_ins_i        (rq_ins),
      .rd_lend_i       (rd_lend),
      .wq_ins_valid_i  (wq_ins_valid),
      .wq_ins_i        (wq_ins),
      .wq_ins_idx_o    (wq_ins_idx),
      .rq_free_o       (rq_free),
      .wq_free_o       (wq_free),
      .rows_i          (rows),
      .ready_i         (ready),
      .pick_i          (pick),
      .ctl_i           (sched_ctl),
      .cand_o          (sched_cand),
      .merge_done_i    (merge_done),
      .wdb_read_done_i (wdb_read_done),
      .retire_hold_i   (retire_hold),
      .replay_busy_i   (replay_busy),
      .rank_pending_o  (rank_pending),
      .urgent_pending_o(urgent_pending)
  );

  // ===========================================================================
  // Scheduler and timing
  // ===========================================================================

  opd_scheduler u_scheduler (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .cand_i         (sched_cand),
      .ctl_o          (sched_ctl),
      .ready_i        (ready),
      .rows_i         (rows),
      .init_busy_i    (init_busy),
      .init_cmd_i     (init_cmd),
      .mnt_req_i      (mnt_req),
      .mnt_hold_i     (mnt_hold),
      .act_fence_i    (act_fence),
      .mnt_gnt_o      (mnt_gnt),
      .quiesce_req_i  (quiesce_req),
      .quiesce_ack_o  (quiesce_ack),
      .upd_hold_i     (upd_hold),
      .data_idle_o    (data_idle),
      .cmd_quiet_o    (cmd_quiet),
      .merge_pop_i    (merge_pop),
      .replay_busy_i  (replay_busy),
      .replay_bundle_i(replay_bundle),
      .pick_o         (pick),
      .pick_hot_o     (pick_hot),
      .issue_o        (issue)
  );

  opd_bank_timing u_bank_timing (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (cfg),
      .pick_i    (pick),
      .pick_hot_i(pick_hot),
      .ready_o   (ready),
      .rows_o    (rows)
  );

  // ===========================================================================
  // DFI command encoder
  // ===========================================================================

  opd_dfi_cmd u_dfi_cmd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .issue_i        (issue),
      .init_busy_i    (init_busy),
      .init_cke_i     (init_cke),
      .init_reset_n_i (init_reset_n),
      .dfi_address_o  (dfi_address_o),
      .dfi_bg_o       (dfi_bg_o),
      .dfi_ba_o       (dfi_ba_o),
      .dfi_act_n_o    (dfi_act_n_o),
      .dfi_cs_n_o     (dfi_cs_n_o),
      .dfi_cke_o      (dfi_cke_o),
      .dfi_odt_o      (dfi_odt_o),
      .dfi_reset_n_o  (dfi_reset_n_o),
      .dfi_parity_in_o(dfi_parity_in_o)
  );

  // ===========================================================================
  // Alert recovery and replay
  // ===========================================================================

  opd_alert_replay u_alert_replay (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .init_done_i    (init_done),
      .dfi_alert_n_i  (dfi_alert_n_i),
      .ref_overrun_i  (ref_overrun),
      .issue_i        (issue),
      .ready_i        (ready),
      .rows_i         (rows),
      .replay_busy_o  (replay_busy),
      .replay_bundle_o(replay_bundle),
      .retire_hold_o  (retire_hold),
      .lost_mark_o    (lost_mark),
      .fatal_o        (replay_fatal),
      .alert_o        (alert_evt),
      .alert_lost_o   (alert_lost),
      .alert_ranks_o  (alert_ranks),
      .alert_count_o  (alert_count),
      .alert_first_o  (alert_first)
  );

  // ===========================================================================
  // Data paths
  // ===========================================================================

  opd_wr_path #(
      .WdbDepth(WrqEntries)
  ) u_wr_path (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .ins_valid_i       (wq_ins_valid),
      .ins_idx_i         (wq_ins_idx),
      .ins_data_i        (wq_ins_data),
      .ins_strb_i        (wq_ins_strb),
      .issue_i           (issue),
      .rret_i            (rret),
      .dfi_wrdata_en_o   (dfi_wrdata_en_o),
      .dfi_wrdata_o      (dfi_wrdata_o),
      .dfi_wrdata_dbi_n_o(dfi_wrdata_dbi_n_o),
      .fwd_valid_o       (fwd_valid),
      .fwd_data_o        (fwd_data),
      .merge_done_o      (merge_done),
      .merge_pop_o       (merge_pop),
      .wdb_read_done_o   (wdb_read_done),
      .wdb_stall_o       (wdb_stall)
  );

  opd_rd_path u_rd_path (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .issue_i           (issue),
      .dfi_rddata_en_o   (dfi_rddata_en_o),
      .dfi_rddata_valid_i(dfi_rddata_valid_i),
      .dfi_rddata_i      (dfi_rddata_i),
      .dfi_rddata_dbi_n_i(dfi_rddata_dbi_n_i),
      .fwd_valid_i       (fwd_valid),
      .fwd_data_i        (fwd_data),
      .lost_mark_i       (lost_mark),
      .port_rret_o       (port_rret),
      .rret_o            (rret),
      .rret_next_valid_o (rret_next_valid),
      .rret_next_o       (rret_next),
      .ecc_evt_o         (ecc_evt),
      .idle_o            (rd_idle)
  );

  // ===========================================================================
  // Quiet status
  // ===========================================================================

  assign quiesced = data_idle && (rq_free == (QIdxW + 1)'(RdqEntries)) &&
                    (wq_free == (QIdxW + 1)'(WrqEntries));

  // ===========================================================================
  // Size checks
  // ===========================================================================

  // Each reserve must leave at least one entry to the normal classes
  if (RdqEntries > RdqDepth || RdqEntries <= UrgentRsv) begin : g_bad_rdq
    $fatal(1, "opd_top: RdqEntries %0d outside %0d to %0d", RdqEntries, UrgentRsv + 1, RdqDepth);
  end
  if (WrqEntries > WrqDepth || WrqEntries < 2) begin : g_bad_wrq
    $fatal(1, "opd_top: WrqEntries %0d outside 2 to %0d", WrqEntries, WrqDepth);
  end
  // The ROB scales its urgent reserve with RobEntries and needs two reserved slots
  if (RobEntries > RobDepth || RobEntries * RobUrgentRsv < 2 * RobDepth) begin : g_bad_rob
    $fatal(
        1,
        "opd_top: RobEntries %0d outside %0d to %0d",
        RobEntries,
        (2 * RobDepth + RobUrgentRsv - 1) / RobUrgentRsv,
        RobDepth
    );
  end
  if (ReadBursts > PortBursts || ReadBursts <= UrgentBurstRsv) begin : g_bad_bursts
    $fatal(
        1, "opd_top: ReadBursts %0d outside %0d to %0d", ReadBursts, UrgentBurstRsv + 1, PortBursts
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  logic a_update;

  assign a_update = dfi_ctrlupd_req_o || dfi_phyupd_ack_o;

  a_no_command_in_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_update |-> (dfi_cs_n_o == '1) && (dfi_wrdata_en_o == '0) && (dfi_rddata_en_o == '0));

  a_cke_stable_in_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_update && $past(a_update) |-> $stable(dfi_cke_o));
`endif
  // verilog_format: on

endmodule
