// =============================================================================
// opd_dbi_dec.sv : read data bus inversion per byte lane
// =============================================================================

module opd_dbi_dec #(
  parameter int unsigned Lanes = 72
) (
  input  logic               enable_i,
  input  logic [Lanes*8-1:0] data_i,
  input  logic [  Lanes-1:0] dbi_n_i,
  output logic [Lanes*8-1:0] data_o
);

  localparam int unsigned ByteW = 8;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign data_o[lane*ByteW+:ByteW] =
        data_i[lane*ByteW+:ByteW] ^ {ByteW{enable_i && !dbi_n_i[lane]}};
  end

endmodule
