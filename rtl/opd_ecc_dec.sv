// =============================================================================
// opd_ecc_dec.sv : Hsiao (72,64) correct and detect
// =============================================================================

module opd_ecc_dec
  import opd_ecc_pkg::*;
(
  input  logic [EccDataW+EccCheckW-1:0] code_i,
  output logic [          EccDataW-1:0] data_o,
  output logic                          ce_o,
  output logic                          ue_o,
  output logic [         EccCheckW-1:0] syndrome_o
);

  logic [ EccDataW-1:0] data;
  logic [EccCheckW-1:0] check;
  logic [EccCheckW-1:0] recomputed;
  logic [ EccDataW-1:0] flip;
  logic                 check_error;

  assign data  = code_i[EccDataW-1:0];
  assign check = code_i[EccDataW+:EccCheckW];

  opd_ecc_enc u_enc (
    .data_i (data),
    .check_o(recomputed)
  );

  assign syndrome_o = check ^ recomputed;

  // Data bit locator
  always_comb begin
    for (int unsigned i = 0; i < EccDataW; i++) begin
      flip[i] = syndrome_o == HsiaoCol[i];
    end
  end

  assign check_error = (syndrome_o != '0) && ((syndrome_o & (syndrome_o - 1'b1)) == '0);
  assign ce_o        = (|flip) | check_error;
  assign ue_o        = (|syndrome_o) & ~ce_o;
  assign data_o      = data ^ flip;

endmodule
