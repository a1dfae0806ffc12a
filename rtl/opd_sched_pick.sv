// =============================================================================
// opd_sched_pick.sv : highest key among ready candidates
// =============================================================================

module opd_sched_pick #(
    parameter int unsigned Num  = 8,
    parameter int unsigned KeyW = 8
) (
    // Clock and reset serve the assertions only
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [Num-1:0]           ok_i,
    input  logic [Num-1:0][KeyW-1:0] key_i,
    output logic [Num-1:0]           sel_o
);

  // ===========================================================================
  // Pairwise compare
  // ===========================================================================

  // Every pair is compared in parallel, so the depth is one key compare and
  // one AND over the candidates. Equal keys go to the lower index.
  always_comb begin
    for (int a = 0; a < Num; a++) begin
      logic beaten;
      beaten = 1'b0;
      for (int b = 0; b < Num; b++) begin
        if (b != a) begin
          beaten |= ok_i[b] && ((key_i[b] > key_i[a]) || ((key_i[b] == key_i[a]) && (b < a)));
        end
      end
      sel_o[a] = ok_i[a] && !beaten;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sel_o));

  a_winner_if_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|ok_i) |-> (|sel_o));
`endif

endmodule
