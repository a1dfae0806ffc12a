// =============================================================================
// opd_rr_pick.sv : round-robin pick from a request vector
// =============================================================================

module opd_rr_pick #(
    parameter  int unsigned Num  = 4,
    localparam int unsigned IdxW = (Num > 1) ? $clog2(Num) : 1
) (
    input  logic [ Num-1:0] req_i,
    input  logic [IdxW-1:0] ptr_i,
    output logic [ Num-1:0] gnt_o,
    output logic [IdxW-1:0] idx_o,
    output logic            any_o
);

  // First request at or after the pointer, wrapping once
  always_comb begin
    gnt_o = '0;
    idx_o = '0;
    any_o = 1'b0;
    for (int unsigned i = 0; i < Num; i++) begin
      int unsigned candidate;

      candidate = int'(ptr_i) + i;
      if (candidate >= Num) begin
        candidate = candidate - Num;
      end
      if (!any_o && req_i[candidate]) begin
        any_o            = 1'b1;
        idx_o            = IdxW'(candidate);
        gnt_o[candidate] = 1'b1;
      end
    end
  end

endmodule
