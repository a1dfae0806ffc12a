// =============================================================================
// opd_age_pick.sv : highest key, then oldest entry per slot
// =============================================================================

module opd_age_pick #(
    parameter int unsigned Depth    = 64,
    parameter int unsigned NumSlots = 8,
    parameter int unsigned SlotW    = 3,
    parameter int unsigned KeyW     = 3
) (
    // Clock and reset serve the assertions only
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Depth-1:0] elig_i,
    input  logic [ KeyW-1:0] key_i  [   Depth],
    input  logic [SlotW-1:0] slot_i [   Depth],
    input  logic [Depth-1:0] older_i[   Depth],
    output logic [Depth-1:0] sel_o  [NumSlots]
);

  localparam int unsigned NumKeys = 2 ** KeyW;

  // ===========================================================================
  // Entry sets by slot and key
  // ===========================================================================

  logic [Depth-1:0] in_slot  [NumSlots];
  logic [Depth-1:0] key_equal[ NumKeys];
  logic [Depth-1:0] key_above[ NumKeys];

  always_comb begin
    in_slot   = '{default: '0};
    key_equal = '{default: '0};
    for (int j = 0; j < Depth; j++) begin
      in_slot[slot_i[j]][j]  = elig_i[j];
      key_equal[key_i[j]][j] = elig_i[j];
    end
    key_above[NumKeys-1] = '0;
    for (int v = NumKeys - 2; v >= 0; v--) begin
      key_above[v] = key_above[v+1] | key_equal[v+1];
    end
  end

  // ===========================================================================
  // Dominance
  // ===========================================================================

  // An entry loses to any eligible entry of its slot with a higher key, or
  // with the same key and an earlier insertion.
  logic [Depth-1:0] win;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      win[i] = elig_i[i] &&
               !(|(in_slot[slot_i[i]] &
                   (key_above[key_i[i]] | (key_equal[key_i[i]] & older_i[i]))));
    end
    for (int s = 0; s < NumSlots; s++) begin
      sel_o[s] = win & in_slot[s];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar s = 0; s < NumSlots; s++) begin : g_chk
    a_one_per_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sel_o[s]));

    a_pick_if_any :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (|in_slot[s]) |-> (|sel_o[s]));
  end
`endif

endmodule
