// =============================================================================
// opd_dbi_enc.sv : write data bus inversion per byte lane
// =============================================================================

module opd_dbi_enc #(
  parameter int unsigned Lanes = 72
) (
  input  logic               enable_i,
  input  logic [Lanes*8-1:0] data_i,
  output logic [Lanes*8-1:0] data_o,
  output logic [  Lanes-1:0] dbi_n_o
);

  localparam int unsigned ByteW = 8;
  localparam int unsigned CountW = $clog2(ByteW + 1);
  localparam int unsigned MaxZeros = 4;

  logic [Lanes-1:0] invert;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic [ ByteW-1:0] byte_in;
    logic [CountW-1:0] zeros;

    assign byte_in = data_i[lane*ByteW+:ByteW];

    always_comb begin
      zeros = '0;
      for (int unsigned bit_idx = 0; bit_idx < ByteW; bit_idx++) begin
        zeros += CountW'(~byte_in[bit_idx]);
      end
    end

    assign invert[lane]              = enable_i && (zeros > CountW'(MaxZeros));
    assign data_o[lane*ByteW+:ByteW] = byte_in ^ {ByteW{invert[lane]}};
    assign dbi_n_o[lane]             = ~invert[lane];
  end

endmodule
