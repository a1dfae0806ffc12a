// =============================================================================
// opd_timing_group.sv : timing state of one bank group
// =============================================================================

// Rules between bank groups of one rank are kept at the follower, so each
// group counts the commands of the other three groups separately from its own.
module opd_timing_group
  import opd_pkg::*;
#(
  parameter int unsigned TimerW = 12
) (
  input logic clk_i,
  input logic rst_ni,

  // Rule gaps and phases
  input logic [TimerW-1:0] gap_rrd_l_i,
  input logic [TimerW-1:0] gap_rrd_s_i,
  input logic [TimerW-1:0] gap_rd_ccd_l_i,
  input logic [TimerW-1:0] gap_wr_ccd_l_i,
  input logic [TimerW-1:0] gap_rd_ccd_s_i,
  input logic [TimerW-1:0] gap_wr_ccd_s_i,
  input logic [TimerW-1:0] gap_wtr_l_i,
  input logic [TimerW-1:0] gap_wtr_s_i,
  input logic [       1:0] act_phase_i,
  input logic [       1:0] rd_phase_i,
  input logic [       1:0] wr_phase_i,

  // Commands of the current pick in this group and in the other groups
  input logic act_own_i,
  input logic rd_own_i,
  input logic wr_own_i,
  input logic act_other_i,
  input logic rd_other_i,
  input logic wr_other_i,

  // Group terms of the readiness for the next cycle
  output logic act_ok_o,
  output logic rd_ok_o,
  output logic wr_ok_o
);

  logic       rrd_l_ok;
  logic       rrd_s_ok;
  logic [1:0] ccd_l_ok;
  logic [1:0] ccd_s_ok;
  logic       wtr_l_ok;
  logic       wtr_s_ok;

  // ===========================================================================
  // ACT to ACT
  // ===========================================================================

  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (1),
    .NumTargets(1)
  ) u_rrd_l (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  (gap_rrd_l_i),
    .load_i (act_own_i),
    .phase_i(act_phase_i),
    .ok_o   (rrd_l_ok)
  );

  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (1),
    .NumTargets(1)
  ) u_rrd_s (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  (gap_rrd_s_i),
    .load_i (act_other_i),
    .phase_i(act_phase_i),
    .ok_o   (rrd_s_ok)
  );

  // ===========================================================================
  // CAS to CAS
  // ===========================================================================

  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (2),
    .NumTargets(2)
  ) u_ccd_l (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  ({gap_wr_ccd_l_i, gap_rd_ccd_l_i}),
    .load_i ({wr_own_i, rd_own_i}),
    .phase_i({wr_phase_i, rd_phase_i}),
    .ok_o   (ccd_l_ok)
  );

  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (2),
    .NumTargets(2)
  ) u_ccd_s (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  ({gap_wr_ccd_s_i, gap_rd_ccd_s_i}),
    .load_i ({wr_other_i, rd_other_i}),
    .phase_i({wr_phase_i, rd_phase_i}),
    .ok_o   (ccd_s_ok)
  );

  // ===========================================================================
  // WR to RD
  // ===========================================================================

  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (1),
    .NumTargets(1)
  ) u_wtr_l (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  (gap_wtr_l_i),
    .load_i (wr_own_i),
    .phase_i(rd_phase_i),
    .ok_o   (wtr_l_ok)
  );

  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (1),
    .NumTargets(1)
  ) u_wtr_s (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  (gap_wtr_s_i),
    .load_i (wr_other_i),
    .phase_i(rd_phase_i),
    .ok_o   (wtr_s_ok)
  );

  // ===========================================================================
  // Group terms
  // ===========================================================================

  assign act_ok_o = rrd_l_ok && rrd_s_ok;
  assign rd_ok_o  = ccd_l_ok[0] && ccd_s_ok[0] && wtr_l_ok && wtr_s_ok;
  assign wr_ok_o  = ccd_l_ok[1] && ccd_s_ok[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_act :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(act_own_i && act_other_i));

  a_one_cas :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {rd_own_i, wr_own_i, rd_other_i, wr_other_i}
  ));
`endif

endmodule
