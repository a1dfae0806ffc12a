// =============================================================================
// opd_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module opd_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 32
) (
    input  logic                     clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

`ifdef OPD_ASAP7_MACROS
  // Arrays up to this size stay in flops
  localparam int unsigned FlopBits = 4096;
  localparam bit UseMacro = (Width * Depth) > FlopBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flops

    // ===========================================================================
    // Behavioral array
    // ===========================================================================

    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem[raddr_i];
      end
    end

  end else begin : g_macro

    // ===========================================================================
    // ASAP7 register-file tiles
    // ===========================================================================

    // Smallest fakeregfile that holds the depth, banked in depth past 128 words
    localparam int unsigned MacroDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
    localparam int unsigned MacroWidth = (Depth <= 32) ? 46 : 64;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic [      PadW-1:0]           wdata_pad;
    logic [      Rows-1:0][PadW-1:0] rdata_row;
    logic [MacroAddrW-1:0]           waddr_low;
    logic [MacroAddrW-1:0]           raddr_low;
    logic [      RowW-1:0]           wrow;
    logic [      RowW-1:0]           rrow;
    logic [      RowW-1:0]           rrow_q;

    assign wdata_pad = PadW'(wdata_i);

    // Word and row select
    if (Rows > 1) begin : g_banked
      assign waddr_low = waddr_i[MacroAddrW-1:0];
      assign raddr_low = raddr_i[MacroAddrW-1:0];
      assign wrow      = RowW'(waddr_i >> MacroAddrW);
      assign rrow      = RowW'(raddr_i >> MacroAddrW);
    end else begin : g_single
      assign waddr_low = MacroAddrW'(waddr_i);
      assign raddr_low = MacroAddrW'(raddr_i);
      assign wrow      = '0;
      assign rrow      = '0;
    end

    // The macro output holds between reads, so only the row select is kept here
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rrow_q <= '0;
      end else if (re_i) begin
        rrow_q <= rrow;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (wrow == RowW'(r));
      assign row_re = re_i && (rrow == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (MacroDepth == 32) begin : g_rf32
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (raddr_low),
              .rdata_out(rdata_row[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (waddr_low),
              .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (MacroDepth == 64) begin : g_rf64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (raddr_low),
              .rdata_out(rdata_row[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (waddr_low),
              .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : g_rf128
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (raddr_low),
              .rdata_out(rdata_row[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (waddr_low),
              .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end

    // Pad bits of the last column are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PadW-1:0] rdata_sel;
    /* verilator lint_on UNUSEDSIGNAL */

    assign rdata_sel = rdata_row[rrow_q];
    assign rdata_o   = rdata_sel[Width-1:0];

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "opd_ram_1r1w: Depth must be at least 2");
  end

  // A read of the word being written returns undefined data
  a_no_rw_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(we_i && re_i && (waddr_i == raddr_i)));

  a_waddr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> (int'(waddr_i) < Depth));

  a_raddr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> (int'(raddr_i) < Depth));
`endif

endmodule
