// =============================================================================
// opd_ecc_enc.sv : Hsiao (72,64) check byte encoder
// =============================================================================

module opd_ecc_enc
  import opd_ecc_pkg::*;
(
  input  logic [ EccDataW-1:0] data_i,
  output logic [EccCheckW-1:0] check_o
);

  always_comb begin
    check_o = '0;
    for (int unsigned i = 0; i < EccDataW; i++) begin
      check_o ^= HsiaoCol[i] & {EccCheckW{data_i[i]}};
    end
  end

endmodule
