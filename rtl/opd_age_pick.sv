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
    // older_i[i][j] is set when entry j is older and shares the slot of i
    input  logic [Depth-1:0] older_i[   Depth],
    output logic [Depth-1:0] sel_o  [NumSlots]
);

  localparam int unsigned NumKeys = 2 ** KeyW;

  // ===========================================================================
  // Highest key per slot
  // ===========================================================================

  logic [  Depth-1:0] in_slot  [NumSlots];
  logic [  Depth-1:0] key_equal[ NumKeys];
  logic [NumKeys-1:0] present  [NumSlots];

  always_comb begin
    in_slot   = '{default: '0};
    key_equal = '{default: '0};
    for (int j = 0; j < Depth; j++) begin
      if (int'(slot_i[j]) < NumSlots) begin
        in_slot[slot_i[j]][j] = elig_i[j];
      end
      key_equal[key_i[j]][j] = 1'b1;
    end

    for (int s = 0; s < NumSlots; s++) begin
      for (int v = 0; v < NumKeys; v++) begin
        present[s][v] = |(in_slot[s] & key_equal[v]);
      end
    end
  end

  // ===========================================================================
  // Oldest candidate
  // ===========================================================================

  // A candidate holds the highest key of its slot, so a same-slot older
  // candidate always ties with it on the key.
  logic [  Depth-1:0] cand;
  logic [  Depth-1:0] win;

  // Each entry masks the levels above its own key locally instead of reading
  // a shared chain of per-level flags, because every stage of such a chain
  // fans out to the whole queue.
  logic [NumKeys-1:0] higher[Depth];

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      higher[i] = ~NumKeys'(0) << key_i[i] << 1;
      cand[i]   = elig_i[i] && !(|(present[slot_i[i]] & higher[i]));
    end
    for (int i = 0; i < Depth; i++) begin
      win[i] = cand[i] && !(|(cand & older_i[i]));
    end
    for (int s = 0; s < NumSlots; s++) begin
      sel_o[s] = win & in_slot[s];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Reference order, entry by entry
  logic [Depth-1:0] beaten;

  always_comb begin
    beaten = '0;
    for (int i = 0; i < Depth; i++) begin
      for (int j = 0; j < Depth; j++) begin
        if (elig_i[j] && slot_i[j] == slot_i[i] &&
            (key_i[j] > key_i[i] || (key_i[j] == key_i[i] && older_i[i][j]))) begin
          beaten[i] = 1'b1;
        end
      end
    end
  end

  a_oldest_top_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win == (elig_i & ~beaten));

  for (genvar s = 0; s < NumSlots; s++) begin : g_chk
    a_one_per_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sel_o[s]));

    a_pick_if_any :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (|in_slot[s]) |-> (|sel_o[s]));
  end

  for (genvar i = 0; i < Depth; i++) begin : g_row_chk
    a_row_in_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      elig_i[i] |-> !(|(elig_i & older_i[i] & ~in_slot[slot_i[i]])));
  end
`endif

endmodule
