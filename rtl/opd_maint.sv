// =============================================================================
// opd_maint.sv : refresh, ZQ and power-state manager
// =============================================================================

module opd_maint
  import opd_pkg::*;
#(
    localparam int unsigned PostponedW = 5
) (
    input logic clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input opd_cfg_t cfg_i,
    input logic init_done_i,

    // Queue state
    input logic [MaxRanks-1:0] rank_pending_i,
    input logic                urgent_pending_i,
    input logic [MaxRanks-1:0] mrs_hold_i,

    // DFI update
    input  logic ref_flush_i,
    output logic ref_clear_o,

    // Alert recovery
    input logic lost_mark_i,
    input logic replay_busy_i,

    // Run-time MRS source
    // Only the command, rank and register select are used
    // verilator lint_off UNUSEDSIGNAL
    input opd_mcmd_t mrs_req_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic      mrs_gnt_i,

    // Maintenance source
    output opd_mcmd_t                mnt_req_o,
    output logic      [MaxRanks-1:0] mnt_hold_o,
    output logic      [MaxRanks-1:0] act_fence_o,
    input  logic                     mnt_gnt_i,

    // Rank state
    output logic [MaxRanks-1:0]                 rank_sleep_o,
    output logic [MaxRanks-1:0]                 rank_self_refresh_o,
    output logic [MaxRanks-1:0][PostponedW-1:0] ref_postponed_o,
    output logic                                ref_overrun_o,

    // DFI low power
    output logic       dfi_lp_ctrl_req_o,
    output logic [3:0] dfi_lp_ctrl_wakeup_o,
    input  logic       dfi_lp_ctrl_ack_i
);

  // ===========================================================================
  // Configuration copy
  // ===========================================================================

  // The rank sequencers take the whole copy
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

  // 256 DFI cycles, below tXSDLL at every supported speed bin
  localparam logic [3:0] LpWakeup = 4'd4;
  // MR3 on BG0, BA1 and BA0
  localparam logic [2:0] Mr3Select = 3'd3;

  logic      [MaxRanks-1:0] configured;
  logic      [MaxRanks-1:0] enable;
  logic      [MaxRanks-1:0] owed;
  logic      [MaxRanks-1:0] forced;
  logic      [MaxRanks-1:0] forced_near;
  logic      [MaxRanks-1:0] pull_ok;
  logic      [MaxRanks-1:0] pad_ok;
  logic      [MaxRanks-1:0] room;
  logic      [MaxRanks-1:0] count_doubt;
  logic                     mr3_gnt;
  logic      [MaxRanks-1:0] mr3_write_q;
  logic      [MaxRanks-1:0] zq_due;
  logic      [MaxRanks-1:0] zq_near;
  logic      [MaxRanks-1:0] tick;
  logic      [MaxRanks-1:0] overrun;
  logic                     overrun_q;
  logic      [MaxRanks-1:0] sre_done;
  logic      [MaxRanks-1:0] ref_done;
  logic      [MaxRanks-1:0] extra_done;
  logic      [MaxRanks-1:0] sre_wait;
  logic      [MaxRanks-1:0] zq_done;
  logic      [MaxRanks-1:0] forfeit;
  logic      [MaxRanks-1:0] ref_owed;
  logic      [MaxRanks-1:0] settled;
  logic      [MaxRanks-1:0] offer;
  logic      [MaxRanks-1:0] gnt;
  opd_mc_e   [MaxRanks-1:0] rank_cmd;
  logic      [   RankW-1:0] slot_rank;
  logic                     slot_any;
  opd_mcmd_t                req_q;
  logic      [   RankW-1:0] turn_q;
  logic                     all_self_q;
  logic                     lp_req_q;
  logic                     lp_ack_q;
  logic                     lp_clear;

  assign configured = cfg_q.map.two_ranks ? '1 : MaxRanks'(1);
  assign enable     = init_done_i ? configured : '0;

  // ===========================================================================
  // Per-rank timers and state machines
  // ===========================================================================

  for (genvar r = 0; r < MaxRanks; r++) begin : g_rank
    logic [ReachW-1:0] pull_reach;

    opd_refresh #(
        .Rank(r)
    ) u_refresh (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cfg_i        (cfg_q),
        .run_i        (enable[r]),
        .pause_i      (rank_self_refresh_o[r]),
        .sre_done_i   (sre_done[r]),
        .ref_done_i   (ref_done[r]),
        .extra_done_i (extra_done[r]),
        .zq_done_i    (zq_done[r]),
        .forfeit_i    (forfeit[r]),
        .ref_owed_i   (ref_owed[r]),
        .count_doubt_i(count_doubt[r]),
        .owed_o       (owed[r]),
        .forced_o     (forced[r]),
        .forced_near_o(forced_near[r]),
        .pull_ok_o    (pull_ok[r]),
        .pad_ok_o     (pad_ok[r]),
        .room_o       (room[r]),
        .sre_wait_o   (sre_wait[r]),
        .zq_due_o     (zq_due[r]),
        .zq_near_o    (zq_near[r]),
        .tick_o       (tick[r]),
        .pull_reach_o (pull_reach),
        .overrun_o    (overrun[r]),
        .postponed_o  (ref_postponed_o[r])
    );

    opd_maint_rank u_rank (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .cfg_i           (cfg_q),
        .enable_i        (enable[r]),
        .rank_pending_i  (rank_pending_i[r]),
        .urgent_pending_i(urgent_pending_i),
        .mrs_hold_i      (mrs_hold_i[r]),
        .mr3_write_i     (mr3_write_q[r]),
        .lp_clear_i      (lp_clear),
        .flush_i         (ref_flush_i),
        .lost_mark_i     (lost_mark_i),
        .replay_busy_i   (replay_busy_i),
        .owed_i          (owed[r]),
        .forced_i        (forced[r]),
        .forced_near_i   (forced_near[r]),
        .pull_ok_i       (pull_ok[r]),
        .pad_ok_i        (pad_ok[r]),
        .room_i          (room[r]),
        .sre_wait_i      (sre_wait[r]),
        .zq_due_i        (zq_due[r]),
        .zq_near_i       (zq_near[r]),
        .tick_i          (tick[r]),
        .pull_reach_i    (pull_reach),
        .cmd_o           (rank_cmd[r]),
        .gnt_i           (gnt[r]),
        .hold_o          (mnt_hold_o[r]),
        .fence_o         (act_fence_o[r]),
        .sleep_o         (rank_sleep_o[r]),
        .self_refresh_o  (rank_self_refresh_o[r]),
        .settled_o       (settled[r]),
        .sre_done_o      (sre_done[r]),
        .ref_done_o      (ref_done[r]),
        .extra_done_o    (extra_done[r]),
        .zq_done_o       (zq_done[r]),
        .forfeit_o       (forfeit[r]),
        .ref_owed_o      (ref_owed[r]),
        .count_doubt_o   (count_doubt[r])
    );

    assign offer[r] = (rank_cmd[r] != McNone);
    assign gnt[r]   = mnt_gnt_i && (req_q.rank == RankW'(r));
  end

  // A rank in self-refresh keeps its debt until SRX, so only awake ranks count
  assign ref_clear_o = ((owed & enable & ~rank_self_refresh_o) == '0);

  // Refresh overrun of any rank, to the fatal stop of alert recovery
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q <= 1'b0;
    end else begin
      overrun_q <= |overrun;
    end
  end

  assign ref_overrun_o = overrun_q;

  // ===========================================================================
  // Run-time MRS to MR3
  // ===========================================================================

  // The device restarts its REF count at an MRS to MR3, and the rank does
  // the same. The grant arrives late in the cycle and is registered before
  // it reaches the rank.
  assign mr3_gnt = mrs_gnt_i && (mrs_req_i.cmd == McMrs) && (mrs_req_i.bg == BgW'(Mr3Select[2])) &&
      (mrs_req_i.ba == Mr3Select[1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mr3_write_q <= '0;
    end else begin
      mr3_write_q <= mr3_gnt ? MaxRanks'(1) << mrs_req_i.rank : '0;
    end
  end

  // ===========================================================================
  // Shared maintenance slot
  // ===========================================================================

  // The pointer turns every cycle, so a rank whose command waits on its
  // timing delays the other rank by one cycle at most.
  // The grant goes back by the rank of the request register
  // verilator lint_off PINCONNECTEMPTY
  opd_rr_pick #(
      .Num(MaxRanks)
  ) u_slot_pick (
      .req_i(offer),
      .ptr_i(turn_q),
      .gnt_o(),
      .idx_o(slot_rank),
      .any_o(slot_any)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else begin
      turn_q <= turn_q + 1'b1;
    end
  end

  // The request leaves from a register, which keeps the refresh floors and
  // the rank sequencers out of the scheduler's cycle. A grant clears it for
  // one cycle, because the offer loaded beside the grant may be the command
  // just granted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (mnt_gnt_i || !slot_any) begin
      req_q <= '0;
    end else begin
      req_q      <= '0;
      req_q.cmd  <= rank_cmd[slot_rank];
      req_q.rank <= slot_rank;
    end
  end

  assign mnt_req_o = req_q;

  // ===========================================================================
  // DFI low power
  // ===========================================================================

  // The request rises two cycles after the last rank settles in self-refresh,
  // ALERT.window + 4 cycles after its SRE grant, and drops in the cycle after
  // a rank starts to leave.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      all_self_q <= 1'b0;
      lp_req_q   <= 1'b0;
      lp_ack_q   <= 1'b0;
    end else begin
      all_self_q <= init_done_i && ((settled | ~configured) == '1);
      lp_req_q   <= all_self_q && init_done_i && ((settled | ~configured) == '1);
      lp_ack_q   <= dfi_lp_ctrl_ack_i;
    end
  end

  // SRX is offered a cycle ahead of its grant, so it also waits for the raw
  // acknowledge to drop
  assign lp_clear             = !lp_req_q && !lp_ack_q && !dfi_lp_ctrl_ack_i;
  assign dfi_lp_ctrl_req_o    = lp_req_q;
  assign dfi_lp_ctrl_wakeup_o = LpWakeup;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  logic [MaxRanks-1:0] a_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_hold_q <= '0;
    end else begin
      a_hold_q <= mnt_hold_o;
    end
  end

  // The scheduler blocks a rank from the hold of the cycle before
  a_req_after_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mnt_req_o.cmd != McNone) |-> a_hold_q[mnt_req_o.rank]);

  a_gnt_with_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mnt_gnt_i |-> (mnt_req_o.cmd != McNone));

  a_req_under_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mnt_req_o.cmd != McNone) |-> mnt_hold_o[mnt_req_o.rank]);

  a_granted_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mnt_gnt_i |=> (mnt_req_o.cmd == McNone));

  a_mr3_write_from_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mr3_write_q != '0) |-> $onehot(mr3_write_q) && $past(mrs_gnt_i));

  a_one_rank_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt));

  a_configured_ranks_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((mnt_hold_o | act_fence_o) & ~configured) == '0);

  a_lp_with_self_refresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dfi_lp_ctrl_req_o |-> ((rank_self_refresh_o | ~configured) == '1));

  a_lp_after_settle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(dfi_lp_ctrl_req_o) |-> $past(all_self_q, 1) && $past(mnt_req_o.cmd, 1) == McNone);

  a_no_srx_under_lp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mnt_req_o.cmd == McSrx) |-> !dfi_lp_ctrl_req_o && !lp_ack_q);

  a_overrun_of_running_rank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (overrun & ~enable) == '0);
`endif
  // verilog_format: on

endmodule
