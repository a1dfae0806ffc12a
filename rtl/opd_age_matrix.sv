// =============================================================================
// opd_age_matrix.sv : insertion order of queue entries
// =============================================================================

module opd_age_matrix #(
    parameter int unsigned Depth     = 64,
    parameter int unsigned SlotW     = 3,
    // Without the full order, older_o reads as zero and holds no flops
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
    input  logic [SlotW-1:0] ins_slot_i,
    // Slot of every entry, fixed while the entry is live
    input  logic [SlotW-1:0] slot_i         [Depth],
    // older_o[i][j] is set when entry j was written before entry i
    output logic [Depth-1:0] older_o        [Depth],
    output logic [Depth-1:0] older_in_slot_o[Depth]
);

  // ===========================================================================
  // Order rows
  // ===========================================================================

  // A new entry is younger than every other entry, and its column is cleared
  // in every other row. The second matrix keeps only the entries that share
  // the new entry's slot. Bits of free entries are meaningless and masked by
  // every user.
  logic [Depth-1:0] older_q[Depth];
  logic [Depth-1:0] in_slot_q[Depth];
  logic [Depth-1:0] ins_vec;
  logic [Depth-1:0] ins_peers;

  assign ins_vec = ins_valid_i ? (Depth'(1) << ins_idx_i) : '0;

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      ins_peers[j] = (slot_i[j] == ins_slot_i) && !ins_vec[j];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_slot_q <= '{default: '0};
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (ins_vec[i]) begin
          in_slot_q[i] <= ins_peers;
        end else begin
          in_slot_q[i] <= in_slot_q[i] & ~ins_vec;
        end
      end
    end
  end

  if (FullOrder) begin : g_full
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        older_q <= '{default: '0};
      end else begin
        for (int i = 0; i < Depth; i++) begin
          if (ins_vec[i]) begin
            older_q[i] <= ~ins_vec;
          end else begin
            older_q[i] <= older_q[i] & ~ins_vec;
          end
        end
      end
    end
  end else begin : g_slot_only
    assign older_q = '{default: '0};
  end

  assign older_o         = older_q;
  assign older_in_slot_o = in_slot_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The proofs read these checks as well. Induction needs the same-slot rows
  // tied to the slots of the entries and to the full order.
`ifndef SYNTHESIS
  `define OPD_AGE_MATRIX_CHECKS
`elsif FORMAL
  `define OPD_AGE_MATRIX_CHECKS
`endif

`ifdef OPD_AGE_MATRIX_CHECKS
  for (genvar k = 0; k < Depth; k++) begin : g_chk
    a_not_self :
    assert property (@(posedge clk_i) !rst_ni || !older_q[k][k]);

    a_slot_not_self :
    assert property (@(posedge clk_i) !rst_ni || !in_slot_q[k][k]);
  end

  logic slot_rows_ok;

  always_comb begin
    slot_rows_ok = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      for (int j = 0; j < Depth; j++) begin
        if (FullOrder) begin
          slot_rows_ok &= in_slot_q[i][j] == (older_q[i][j] && slot_i[i] == slot_i[j]);
        end else begin
          slot_rows_ok &= !in_slot_q[i][j] || slot_i[i] == slot_i[j];
        end
      end
    end
  end

  a_slot_rows :
  assert property (@(posedge clk_i) !rst_ni || slot_rows_ok);
  `undef OPD_AGE_MATRIX_CHECKS
`endif

endmodule
