// =============================================================================
// opd_age_matrix_harness.sv : insertions and moves of opd_age_matrix
// =============================================================================

module opd_age_matrix_harness #(
  parameter int unsigned Depth = 6,
  parameter int unsigned SlotW = 2,
  parameter int unsigned IdxW  = $clog2(Depth)
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             ins_valid_i,
  input logic [ IdxW-1:0] ins_idx_i,
  input logic [SlotW-1:0] ins_slot_i,
  input logic [Depth-1:0] fix_i,
  input logic [Depth-1:0] fix_older_i,
  input logic [SlotW-1:0] slot_i     [Depth]
);

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic [Depth-1:0] older  [Depth];
  logic [Depth-1:0] in_slot[Depth];

  opd_age_matrix #(
    .Depth(Depth),
    .SlotW(SlotW)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ins_valid_i    (ins_valid_i),
    .ins_idx_i      (ins_idx_i),
    .ins_slot_i     (ins_slot_i),
    .fix_i          (fix_i),
    .fix_older_i    (fix_older_i),
    .slot_i         (slot_i),
    .older_o        (older),
    .older_in_slot_o(in_slot)
  );

  // ===========================================================================
  // Previous cycle
  // ===========================================================================

  logic             live_q;
  logic             ins_q;
  logic [ IdxW-1:0] ins_idx_q;
  logic [Depth-1:0] fix_q;
  logic [Depth-1:0] fix_older_q;
  logic [Depth-1:0] older_q    [Depth];
  logic [Depth-1:0] ins_vec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= 1'b0;
      ins_q       <= 1'b0;
      ins_idx_q   <= '0;
      fix_q       <= '0;
      fix_older_q <= '0;
    end else begin
      live_q      <= 1'b1;
      ins_q       <= ins_valid_i && (int'(ins_idx_i) < Depth);
      ins_idx_q   <= ins_idx_i;
      fix_q       <= fix_i;
      fix_older_q <= fix_older_i;
    end
  end

  // The order of the previous cycle is compared only while live_q is set
  always_ff @(posedge clk_i) begin
    older_q <= older;
  end

  assign ins_vec_q = ins_q ? (Depth'(1) << ins_idx_q) : '0;

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Every pair is ordered one way, a written entry is behind every other, a
  // moved entry is behind exactly the unmoved entries it was not older than,
  // and pairs of moved entries or of unmoved entries keep their order
  logic pairs_ok;
  logic ins_ok;
  logic fix_ok;
  logic among_ok;
  logic kept_ok;
  logic slot_ok;

  always_comb begin
    pairs_ok = 1'b1;
    ins_ok   = 1'b1;
    fix_ok   = 1'b1;
    among_ok = 1'b1;
    kept_ok  = 1'b1;
    slot_ok  = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      pairs_ok &= !older[i][i] && !in_slot[i][i];
      for (int j = 0; j < Depth; j++) begin
        if (j != i) begin
          pairs_ok &= older[i][j] != older[j][i];
          slot_ok  &= in_slot[i][j] == (older[i][j] && (slot_i[i] == slot_i[j]));
          if (ins_vec_q[i]) begin
            ins_ok &= older[i][j];
          end else if (!ins_vec_q[j]) begin
            if (fix_q[i] && fix_q[j]) begin
              among_ok &= older[i][j] == older_q[i][j];
            end else if (fix_q[i]) begin
              fix_ok &= older[i][j] == !fix_older_q[j];
            end else if (!fix_q[j]) begin
              kept_ok &= older[i][j] == older_q[i][j];
            end
          end
        end
      end
    end
  end

  // A move of two entries or more, in the cycle of a write, that places a
  // marked entry ahead of another entry
  logic many_moved;

  always_comb begin
    many_moved = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      for (int j = i + 1; j < Depth; j++) begin
        many_moved |= fix_q[i] && fix_q[j];
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The move names no entry being written
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!(ins_valid_i && (int'(ins_idx_i) < Depth) && fix_i[ins_idx_i]));
    end
  end

  a_pairs :
  assert property (@(posedge clk_i) !rst_ni || pairs_ok);
  a_slot :
  assert property (@(posedge clk_i) !rst_ni || slot_ok);
  a_ins_youngest :
  assert property (@(posedge clk_i) !rst_ni || !live_q || ins_ok);
  a_fix_order :
  assert property (@(posedge clk_i) !rst_ni || !live_q || fix_ok);
  a_fix_among :
  assert property (@(posedge clk_i) !rst_ni || !live_q || among_ok);
  a_order_kept :
  assert property (@(posedge clk_i) !rst_ni || !live_q || kept_ok);

  c_move_ahead :
  cover property (@(posedge clk_i) rst_ni && (fix_q != '0) && ins_q && (fix_older_q != '0));
  c_move_many :
  cover property (@(posedge clk_i) rst_ni && live_q && many_moved && ins_q &&
                  ((fix_older_q & ~fix_q & ~ins_vec_q) != '0));
`endif

endmodule
