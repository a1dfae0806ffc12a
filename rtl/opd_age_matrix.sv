// =============================================================================
// opd_age_matrix.sv : age order of queue entries
// =============================================================================

module opd_age_matrix #(
    parameter int unsigned Depth     = 64,
    parameter int unsigned SlotW     = 3,
    // Without the full order, older_o reads as zero
    parameter bit          FullOrder = 1'b1,
    parameter int unsigned IdxW      = $clog2(Depth)
) (
    input  logic             clk_i,
    // The assertions use the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             ins_valid_i,
    input  logic [ IdxW-1:0] ins_idx_i,
    // The slots are compared on the live entries instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [SlotW-1:0] ins_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Entries moved ahead of the entries they are older than
    input  logic [Depth-1:0] fix_i,
    input  logic [Depth-1:0] fix_older_i,
    // Slot of every entry, fixed while the entry is live
    input  logic [SlotW-1:0] slot_i         [Depth],
    // older_o[i][j] is set when entry j was written before entry i
    output logic [Depth-1:0] older_o        [Depth],
    output logic [Depth-1:0] older_in_slot_o[Depth]
);

  // ===========================================================================
  // Order of every pair
  // ===========================================================================

  // One bit per pair of entries i < j, set when entry j was written before
  // entry i. The pair j, i reads as its inverse, so a new entry sets the bits
  // of its lower partners and clears those of its higher ones. The same-slot
  // rows are the order masked by a slot compare of the two entries. A move
  // places every marked entry ahead of the entries of fix_older_i and behind
  // the rest, and keeps the order among the marked entries. Bits of free
  // entries are meaningless and masked by every user.
  localparam int unsigned Pairs = Depth * (Depth - 1) / 2;

  function automatic int unsigned pair_index(int unsigned low, int unsigned high);
    return low * Depth - low * (low + 1) / 2 + high - low - 1;
  endfunction

  logic [Pairs-1:0] later_q;
  logic [Depth-1:0] ins_vec;
  logic [Depth-1:0] older[Depth];
  logic [Depth-1:0] in_slot[Depth];

  assign ins_vec = ins_valid_i ? (Depth'(1) << ins_idx_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      later_q <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        for (int j = i + 1; j < Depth; j++) begin
          if (ins_vec[i]) begin
            later_q[pair_index(i, j)] <= 1'b1;
          end else if (ins_vec[j]) begin
            later_q[pair_index(i, j)] <= 1'b0;
          end else if (fix_i[i] && !fix_i[j]) begin
            later_q[pair_index(i, j)] <= !fix_older_i[j];
          end else if (fix_i[j] && !fix_i[i]) begin
            later_q[pair_index(i, j)] <= fix_older_i[i];
          end
        end
      end
    end
  end

  always_comb begin
    older   = '{default: '0};
    in_slot = '{default: '0};
    for (int i = 0; i < Depth; i++) begin
      for (int j = i + 1; j < Depth; j++) begin
        older[i][j]   = later_q[pair_index(i, j)];
        older[j][i]   = !later_q[pair_index(i, j)];
        in_slot[i][j] = older[i][j] && (slot_i[i] == slot_i[j]);
        in_slot[j][i] = older[j][i] && (slot_i[i] == slot_i[j]);
      end
    end
  end

  assign older_o         = FullOrder ? older : '{default: '0};
  assign older_in_slot_o = in_slot;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar k = 0; k < Depth; k++) begin : g_chk
    a_not_self :
    assert property (@(posedge clk_i) !rst_ni || (!older[k][k] && !in_slot[k][k]));
  end

  // A new entry is younger than every other entry, and a moved entry sits
  // exactly behind the unmarked entries it was not older than
  logic             a_ins_q;
  logic [ IdxW-1:0] a_ins_idx_q;
  logic [Depth-1:0] a_fix_q;
  logic [Depth-1:0] a_fix_older_q;
  logic [Depth-1:0] a_fix_rest;
  logic [Depth-1:0] a_fix_wrong;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_ins_q       <= 1'b0;
      a_ins_idx_q   <= '0;
      a_fix_q       <= '0;
      a_fix_older_q <= '0;
    end else begin
      a_ins_q       <= ins_valid_i;
      a_ins_idx_q   <= ins_idx_i;
      a_fix_q       <= fix_i;
      a_fix_older_q <= fix_older_i;
    end
  end

  // Pairs with an entry written in the move cycle follow the insertion
  assign a_fix_rest = ~a_fix_q & ~(a_ins_q ? (Depth'(1) << a_ins_idx_q) : '0);

  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      a_fix_wrong[k] = a_fix_q[k] && ((older[k] & a_fix_rest) != (~a_fix_older_q & a_fix_rest));
    end
  end

  a_ins_youngest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_ins_q |-> ((older[a_ins_idx_q] | (Depth'(1) << a_ins_idx_q)) == '1));

  a_fix_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_fix_wrong == '0);

  a_fix_not_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(fix_i & ins_vec)));
`endif

endmodule
