// =============================================================================
// opd_timing_bank.sv : open row and timing state of one bank
// =============================================================================

module opd_timing_bank
  import opd_pkg::*;
#(
  parameter int unsigned TimerW = 12
) (
  input logic clk_i,
  input logic rst_ni,

  // Rule gaps and phases
  input logic [TimerW-1:0] gap_rcd_i,
  input logic [TimerW-1:0] gap_ras_i,
  input logic [TimerW-1:0] gap_rc_i,
  input logic [TimerW-1:0] gap_rp_i,
  input logic [TimerW-1:0] gap_rtp_i,
  input logic [TimerW-1:0] gap_wr_i,
  input logic [TimerW-1:0] gap_ras_rp_i,
  input logic [TimerW-1:0] gap_rtp_rp_i,
  input logic [TimerW-1:0] gap_wr_rp_i,
  input logic [       1:0] act_phase_i,
  input logic [       1:0] rd_phase_i,
  input logic [       1:0] wr_phase_i,
  input logic [       1:0] pre_phase_i,

  // Commands of the current pick to this bank
  input logic            act_i,
  input logic [RowW-1:0] row_i,
  input logic            rd_i,
  input logic            wr_i,
  input logic            auto_pre_i,
  input logic            pre_i,
  input logic            refresh_i,

  // Bank terms of the readiness for the next cycle
  output logic act_ok_o,
  output logic rd_ok_o,
  output logic wr_ok_o,
  output logic pre_ok_o,
  output logic prea_ok_o,
  output logic idle_ok_o,

  // Open row
  output logic            open_o,
  output logic [RowW-1:0] row_o
);

  logic            open_q;
  logic            open_d;
  logic [RowW-1:0] row_q;

  logic [     1:0] rcd_ok;
  logic            rc_ok;
  logic            pre_wait_ok;
  logic [     1:0] rp_ok;

  // ===========================================================================
  // Open row
  // ===========================================================================

  always_comb begin
    open_d = open_q;
    if (act_i) begin
      open_d = 1'b1;
    end else if (pre_i || refresh_i || ((rd_i || wr_i) && auto_pre_i)) begin
      open_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      row_q  <= '0;
    end else begin
      open_q <= open_d;
      if (act_i) begin
        row_q <= row_i;
      end
    end
  end

  assign open_o = open_q;
  assign row_o  = row_q;

  // ===========================================================================
  // Rule counters
  // ===========================================================================

  // ACT to RD and WR
  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (1),
    .NumTargets(2)
  ) u_rcd (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  (gap_rcd_i),
    .load_i (act_i),
    .phase_i({wr_phase_i, rd_phase_i}),
    .ok_o   (rcd_ok)
  );

  // ACT to ACT
  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (1),
    .NumTargets(1)
  ) u_rc (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  (gap_rc_i),
    .load_i (act_i),
    .phase_i(act_phase_i),
    .ok_o   (rc_ok)
  );

  // ACT, RD and WR to PRE
  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (3),
    .NumTargets(1)
  ) u_pre_wait (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  ({gap_wr_i, gap_rtp_i, gap_ras_i}),
    .load_i ({wr_i, rd_i, act_i}),
    .phase_i(pre_phase_i),
    .ok_o   (pre_wait_ok)
  );

  // The internal precharge of RDA and WRA starts once tRAS and the CAS rule
  // toward PRE are both met, and the next ACT waits tRP beyond it. Every ACT
  // and CAS therefore also loads its PRE rule plus tRP here. For a row closed
  // by an explicit PRE these loads never exceed the tRP of that PRE.
  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (4),
    .NumTargets(2)
  ) u_rp (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  ({gap_wr_rp_i, gap_rtp_rp_i, gap_ras_rp_i, gap_rp_i}),
    .load_i ({wr_i, rd_i, act_i, pre_i}),
    .phase_i({pre_phase_i, act_phase_i}),
    .ok_o   (rp_ok)
  );

  // ===========================================================================
  // Bank terms
  // ===========================================================================

  assign act_ok_o  = !open_d && rc_ok && rp_ok[0];
  assign rd_ok_o   = open_d && rcd_ok[0];
  assign wr_ok_o   = open_d && rcd_ok[1];
  assign pre_ok_o  = open_d && pre_wait_ok;
  assign prea_ok_o = !open_d || pre_wait_ok;
  assign idle_ok_o = !open_d && rp_ok[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_act_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) act_i |-> !open_q);

  a_cas_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_i || wr_i) |-> open_q);

  a_pre_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pre_i |-> !(act_i || rd_i || wr_i));
`endif

endmodule
