// =============================================================================
// opd_addr_map.sv : line address to DRAM address
// =============================================================================

module opd_addr_map
  import opd_pkg::*;
(
    input  opd_map_t                   map_i,
    input  logic       [LineAddrW-1:0] line_i,
    output opd_daddr_t                 daddr_o
);

  localparam int unsigned RankBit = BgW + ColLineW + BaW;
  localparam int unsigned RowSpan = LineAddrW - RankBit;

  // Line bits above the largest row are out of range and never mapped
  // verilator lint_off UNUSEDSIGNAL
  logic [ RowSpan-1:0] row_field;
  // verilator lint_on UNUSEDSIGNAL
  logic [    RowW-1:0] row_mask;
  logic [    RowW-1:0] row;
  logic [     BgW-1:0] bg;
  logic [     BaW-1:0] ba;
  logic [ColLineW-1:0] col;

  assign bg = line_i[BgW-1:0];
  assign col = line_i[BgW+:ColLineW];
  assign ba = line_i[BgW+ColLineW+:BaW];

  // Row starts above the rank bit when two ranks are fitted
  assign row_field = map_i.two_ranks ? RowSpan'(line_i[LineAddrW-1:RankBit+1])
                                     : line_i[LineAddrW-1:RankBit];

  // Row select 3 is reserved and maps like 2
  always_comb begin
    unique case (map_i.row_sel)
      2'd0:    row_mask = RowW'({MinRowBits{1'b1}});
      2'd1:    row_mask = RowW'({(MinRowBits + 1) {1'b1}});
      default: row_mask = {RowW{1'b1}};
    endcase
  end

  assign row = RowW'(row_field) & row_mask;

  // ===========================================================================
  // Output with optional bank hash
  // ===========================================================================

  always_comb begin
    daddr_o.rank = map_i.two_ranks ? line_i[RankBit] : 1'b0;
    daddr_o.row  = row;
    daddr_o.col  = col;
    daddr_o.bg   = bg;
    daddr_o.ba   = ba;
    if (map_i.bank_hash) begin
      daddr_o.ba = ba ^ row[BaW-1:0];
      daddr_o.bg = bg ^ row[BaW+:BgW];
    end
  end

endmodule
