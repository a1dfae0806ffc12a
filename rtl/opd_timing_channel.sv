// =============================================================================
// opd_timing_channel.sv : data bus turnarounds of the channel
// =============================================================================

module opd_timing_channel
  import opd_pkg::*;
#(
  parameter int unsigned TimerW = 12
) (
  input logic clk_i,
  input logic rst_ni,

  // Rule gaps and phases
  input logic [TimerW-1:0] gap_rtw_i,
  input logic [TimerW-1:0] gap_rtr_rank_i,
  input logic [TimerW-1:0] gap_wtw_rank_i,
  input logic [TimerW-1:0] gap_wtr_rank_i,
  input logic [       1:0] rd_phase_i,
  input logic [       1:0] wr_phase_i,

  // CAS of the current pick per rank
  input logic [MaxRanks-1:0] rd_i,
  input logic [MaxRanks-1:0] wr_i,

  // Channel terms of the readiness for the next cycle, per follower rank
  output logic [MaxRanks-1:0] rd_ok_o,
  output logic [MaxRanks-1:0] wr_ok_o
);

  logic                rtw_ok;
  logic [MaxRanks-1:0] rtr_ok;
  logic [MaxRanks-1:0] wtw_ok;
  logic [MaxRanks-1:0] wtr_ok;

  // ===========================================================================
  // RD to WR in any rank
  // ===========================================================================

  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (1),
    .NumTargets(1)
  ) u_rtw (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  (gap_rtw_i),
    .load_i (|rd_i),
    .phase_i(wr_phase_i),
    .ok_o   (rtw_ok)
  );

  // ===========================================================================
  // Rank to rank
  // ===========================================================================

  for (genvar r = 0; r < MaxRanks; r++) begin : g_rank
    logic rd_other;
    logic wr_other;

    assign rd_other = |(rd_i & ~(MaxRanks'(1) << r));
    assign wr_other = |(wr_i & ~(MaxRanks'(1) << r));

    opd_timing_count #(
      .TimerW    (TimerW),
      .NumLoads  (1),
      .NumTargets(1)
    ) u_rtr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .gap_i  (gap_rtr_rank_i),
      .load_i (rd_other),
      .phase_i(rd_phase_i),
      .ok_o   (rtr_ok[r])
    );

    opd_timing_count #(
      .TimerW    (TimerW),
      .NumLoads  (1),
      .NumTargets(1)
    ) u_wtw (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .gap_i  (gap_wtw_rank_i),
      .load_i (wr_other),
      .phase_i(wr_phase_i),
      .ok_o   (wtw_ok[r])
    );

    opd_timing_count #(
      .TimerW    (TimerW),
      .NumLoads  (1),
      .NumTargets(1)
    ) u_wtr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .gap_i  (gap_wtr_rank_i),
      .load_i (wr_other),
      .phase_i(rd_phase_i),
      .ok_o   (wtr_ok[r])
    );
  end

  assign rd_ok_o = rtr_ok & wtr_ok;
  assign wr_ok_o = wtw_ok & {MaxRanks{rtw_ok}};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_cas :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({rd_i, wr_i}));
`endif

endmodule
