// =============================================================================
// opd_burst_list.sv : split order of bursts, doubly linked
// =============================================================================

module opd_burst_list
  import opd_pkg::*;
#(
    parameter int unsigned Bursts = PortBursts
) (
    input logic clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                 push_i,
    input logic [BurstIdxW-1:0] push_burst_i,
    input logic                 pop_i,
    input logic                 unlink_i,
    input logic [BurstIdxW-1:0] unlink_burst_i,

    output logic                 empty_o,
    output logic [BurstIdxW-1:0] head_o,
    output logic [   Bursts-1:0] head_hot_o
);

  // Links of every burst entry. The next link of the tail and the previous
  // link of the head are left stale and never read.
  logic [   Bursts-1:0][BurstIdxW-1:0] list_next_q;
  logic [   Bursts-1:0][BurstIdxW-1:0] list_prev_q;
  logic                                head_valid_q;
  logic [BurstIdxW-1:0]                head_q;
  logic [   Bursts-1:0]                head_hot_q;
  logic [BurstIdxW-1:0]                tail_q;

  // ===========================================================================
  // Removal
  // ===========================================================================

  // At most one burst leaves per cycle, from the head or by name. The links
  // are read from registers only, so pop_i and unlink_i just select, and a
  // burst unlinked at the head leaves the same next link as a pop.
  logic [BurstIdxW-1:0]                head_next;
  logic [BurstIdxW-1:0]                unlink_next;
  logic [BurstIdxW-1:0]                unlink_prev;
  logic                                remove;
  logic                                remove_head;
  logic                                remove_tail;
  logic                                last_out;
  logic                                push_empty;
  logic [BurstIdxW-1:0]                push_after;
  logic                                middle_out;

  always_comb begin
    head_next = '0;
    for (int b = 0; b < Bursts; b++) begin
      head_next |= list_next_q[b] & {BurstIdxW{head_hot_q[b]}};
    end
  end

  assign unlink_next = list_next_q[unlink_burst_i];
  assign unlink_prev = list_prev_q[unlink_burst_i];

  assign remove = pop_i || unlink_i;
  assign remove_head = pop_i || (unlink_i && (unlink_burst_i == head_q));
  assign remove_tail = (pop_i && (head_q == tail_q)) || (unlink_i && (unlink_burst_i == tail_q));
  assign last_out = remove_head && remove_tail;
  assign middle_out = remove && !remove_head && !remove_tail;

  // Append behind the tail that is left after the removal
  assign push_empty = !head_valid_q || last_out;
  assign push_after = (remove_tail && !remove_head) ? unlink_prev : tail_q;

  // ===========================================================================
  // Links
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_next_q  <= '0;
      list_prev_q  <= '0;
      head_valid_q <= 1'b0;
      head_q       <= '0;
      head_hot_q   <= Bursts'(1);
      tail_q       <= '0;
    end else begin
      head_valid_q <= push_i || (head_valid_q && !last_out);

      // Head
      if (push_i && push_empty) begin
        head_q     <= push_burst_i;
        head_hot_q <= Bursts'(1) << push_burst_i;
      end else if (remove_head && !remove_tail) begin
        head_q     <= head_next;
        head_hot_q <= Bursts'(1) << head_next;
      end

      // Tail
      if (push_i) begin
        tail_q <= push_burst_i;
      end else if (remove_tail && !remove_head) begin
        tail_q <= unlink_prev;
      end

      // Neighbours of a burst taken from the middle
      if (middle_out) begin
        list_next_q[unlink_prev] <= unlink_next;
        list_prev_q[unlink_next] <= unlink_prev;
      end

      // New burst
      if (push_i && !push_empty) begin
        list_next_q[push_after]   <= push_burst_i;
        list_prev_q[push_burst_i] <= push_after;
      end
    end
  end

  assign empty_o    = !head_valid_q;
  assign head_o     = head_q;
  assign head_hot_o = head_hot_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [Bursts-1:0] member_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q <= '0;
    end else begin
      if (pop_i) begin
        member_q[head_q] <= 1'b0;
      end
      if (unlink_i) begin
        member_q[unlink_burst_i] <= 1'b0;
      end
      if (push_i) begin
        member_q[push_burst_i] <= 1'b1;
      end
    end
  end

  a_head_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_hot_q == (Bursts'(1) << head_q));

  a_one_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_i && unlink_i));

  a_pop_member :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_q);

  a_unlink_member :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    unlink_i |-> head_valid_q && member_q[unlink_burst_i]);

  a_push_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !member_q[push_burst_i]);

  a_ends_member :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_q |-> member_q[head_q] && member_q[tail_q]);

  a_empty_none :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_valid_q |-> (member_q == '0));

  // The order is walked from the head to the tail, and every member is on it
  // once with its previous link pointing back
  logic [   Bursts-1:0] walk_seen;
  logic                 walk_linked;
  logic [BurstIdxW-1:0] walk_at;

  always_comb begin
    walk_at     = head_q;
    walk_seen   = '0;
    walk_linked = 1'b1;
    for (int step = 0; step < Bursts; step++) begin
      if (!walk_seen[walk_at] && walk_linked) begin
        walk_seen[walk_at] = 1'b1;
        if (walk_at != tail_q) begin
          walk_linked = member_q[list_next_q[walk_at]] && (list_prev_q[list_next_q[walk_at]] == walk_at);
          walk_at = list_next_q[walk_at];
        end
      end
    end
  end

  a_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_q |-> walk_linked && (walk_seen == member_q));
`endif

endmodule
