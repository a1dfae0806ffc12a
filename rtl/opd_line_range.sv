// =============================================================================
// opd_line_range.sv : line address against configured capacity
// =============================================================================

module opd_line_range
  import opd_pkg::*;
(
    // Only the rank count and row width set the capacity
    // verilator lint_off UNUSEDSIGNAL
    input  opd_map_t                 map_i,
    input  logic     [LineAddrW-1:0] line_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     in_range_o
);

  // Smallest capacity is one rank of 15-bit rows
  localparam int unsigned MinCapW = BgW + ColLineW + BaW + MinRowBits;
  localparam int unsigned TopW = LineAddrW - MinCapW;

  logic [     1:0] row_extra;
  logic [     2:0] extra_bits;
  logic [TopW-1:0] allowed;

  // Row select 3 is reserved and maps like 2, as in opd_addr_map
  assign row_extra  = (map_i.row_sel == 2'd3) ? 2'd2 : map_i.row_sel;
  assign extra_bits = 3'(row_extra) + 3'(map_i.two_ranks);
  assign allowed    = ~(TopW'('1) << extra_bits);
  assign in_range_o = (line_i[LineAddrW-1:MinCapW] & ~allowed) == '0;

endmodule
