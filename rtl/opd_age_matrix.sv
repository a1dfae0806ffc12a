// =============================================================================
// opd_age_matrix.sv : insertion order of queue entries
// =============================================================================

module opd_age_matrix #(
    parameter int unsigned Depth = 64,
    parameter int unsigned IdxW  = $clog2(Depth)
) (
    input  logic             clk_i,
    // The assertions use the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             ins_valid_i,
    input  logic [ IdxW-1:0] ins_idx_i,
    // older_o[i][j] is set when entry j was written before entry i
    output logic [Depth-1:0] older_o    [Depth]
);

  // ===========================================================================
  // Order rows
  // ===========================================================================

  // A new entry is younger than every other slot, and its column is cleared
  // in every other row. Bits of free slots are meaningless and masked by
  // every user.
  logic [Depth-1:0] older_q [Depth];
  logic [Depth-1:0] ins_vec;

  assign ins_vec = ins_valid_i ? (Depth'(1) << ins_idx_i) : '0;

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

  assign older_o = older_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar k = 0; k < Depth; k++) begin : g_chk
    a_not_self :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !older_q[k][k]);
  end
`endif

endmodule
