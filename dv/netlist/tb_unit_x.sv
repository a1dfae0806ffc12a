// =============================================================================
// tb_unit_x.sv : unit netlist leaves reset with known outputs
// =============================================================================

`timescale 1ns / 1ps

module tb_unit_x;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 64;

  logic        clk = 1'b0;
  logic        rst_n;
  int unsigned unknown;

  always #1.25 clk = ~clk;

  // Netlist ports at their idle values, written per unit
  `include "dut.svh"

  // ===========================================================================
  // Reset from X, then idle inputs
  // ===========================================================================

  initial begin
    rst_n   = 1'b0;
    unknown = 0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (CheckCycles) begin
      @(negedge clk);
      check_outputs(unknown);
      if (unknown > 16) break;
    end
    if (unknown != 0) $display("xcheck: FAIL, %0d unknown outputs", unknown);
    else $display("xcheck: pass");
    $finish;
  end

endmodule
