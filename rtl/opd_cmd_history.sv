// =============================================================================
// opd_cmd_history.sv : circular record of issued command bundles
// =============================================================================

module opd_cmd_history
  import opd_pkg::*;
#(
  // verilog_format: off
  localparam int unsigned IndexW  = $clog2(HistDepth),
  localparam int unsigned RecordW = 16 + $bits(opd_cas_t) + $bits(opd_act_t) +
  // verilog_format: on
                                    $bits(opd_mcmd_t) + 3 * 2
) (
  input  logic               clk_i,
  // rst_ni also disables the assertions, which Verilator counts as a synchronous use
  // verilator lint_off SYNCASYNCNET
  input  logic               rst_ni,
  // verilator lint_on SYNCASYNCNET

  input  opd_bundle_t        issue_i,
  input  logic [1:0]         cas_phase_i,
  input  logic [1:0]         act_phase_i,
  input  logic [1:0]         mc_phase_i,

  // Next record to be written, and whether the buffer has wrapped
  output logic [IndexW-1:0]  head_o,
  output logic               full_o,

  // Debug read, data valid the cycle after read_i
  input  logic               read_i,
  input  logic [IndexW-1:0]  read_index_i,
  output logic [RecordW-1:0] read_record_o
);

  // One record holds a whole bundle, stamped with the DFI cycle that carries it
  typedef struct packed {
    logic [15:0] stamp;
    logic [1:0]  cas_phase;
    opd_cas_t    cas;
    logic [1:0]  act_phase;
    opd_act_t    act;
    logic [1:0]  mc_phase;
    opd_mcmd_t   mc;
  } record_t;

  logic [15:0]       cycle_q;
  logic [IndexW-1:0] head_q;
  logic              full_q;
  logic              write;
  record_t           record;

  // ===========================================================================
  // Record
  // ===========================================================================

  // A bundle whose only command is a forward sends nothing, so it is not kept.
  assign write = (issue_i.cas.valid && issue_i.cas.kind != CasFwd) || issue_i.act.valid ||
                 (issue_i.mc.cmd != McNone);

  always_comb begin
    record           = '0;
    record.stamp     = cycle_q + 16'd1;
    record.cas_phase = cas_phase_i;
    record.cas       = issue_i.cas;
    record.act_phase = act_phase_i;
    record.act       = issue_i.act;
    record.mc_phase  = mc_phase_i;
    record.mc        = issue_i.mc;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      head_q  <= '0;
      full_q  <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 16'd1;
      if (write) begin
        head_q <= head_q + 1'b1;
        if (head_q == '1) begin
          full_q <= 1'b1;
        end
      end
    end
  end

  assign head_o = head_q;
  assign full_o = full_q;

  // ===========================================================================
  // Storage
  // ===========================================================================

  opd_ram_1r1w #(
    .Width (RecordW),
    .Depth (HistDepth)
  ) u_ram (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .we_i    (write),
    .waddr_i (head_q),
    .wdata_i (record),
    .re_i    (read_i),
    .raddr_i (read_index_i),
    .rdata_o (read_record_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert ($bits(record_t) == RecordW)
    else $error("record width mismatch");
  end

  a_head_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write |=> head_q == $past(head_q) + 1'b1);

  a_head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write |=> $stable(head_q));
`endif
// verilog_format: on

endmodule
