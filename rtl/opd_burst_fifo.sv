// =============================================================================
// opd_burst_fifo.sv : burst index FIFO with a registered head
// =============================================================================

module opd_burst_fifo
  import opd_pkg::*;
#(
    parameter int unsigned Bursts = PortBursts
) (
    input logic clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic                 push_i,
    input  logic [BurstIdxW-1:0] data_i,
    output logic                 full_o,
    input  logic                 pop_i,
    output logic                 empty_o,
    output logic [BurstIdxW-1:0] head_o,
    output logic [   Bursts-1:0] head_hot_o
);

  // The head sits in a register of its own, with a one-hot copy, so that a
  // reader of the head burst sees no FIFO read mux or index decode
  logic                 head_valid_q;
  logic [BurstIdxW-1:0] head_q;
  logic [   Bursts-1:0] head_hot_q;
  logic                 head_load;
  logic                 store_push;
  logic                 store_pop;
  logic                 store_full;
  logic                 store_empty;
  logic [BurstIdxW-1:0] store_head;

  // ===========================================================================
  // Entries behind the head
  // ===========================================================================

  // Unused FIFO status outputs are left open
  // verilator lint_off PINCONNECTEMPTY
  opd_fifo #(
      .Width(BurstIdxW),
      .Depth(Bursts)
  ) u_normal_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (store_push),
      .data_i (data_i),
      .full_o (store_full),
      .pop_i  (store_pop),
      .data_o (store_head),
      .empty_o(store_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign head_load  = push_i && (!head_valid_q || (pop_i && store_empty));
  assign store_push = push_i && !head_load;
  assign store_pop  = pop_i && !store_empty;

  // ===========================================================================
  // Head register
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
      head_hot_q   <= Bursts'(1);
    end else begin
      if (store_pop) begin
        head_q     <= store_head;
        head_hot_q <= Bursts'(1) << store_head;
      end else if (head_load) begin
        head_valid_q <= 1'b1;
        head_q       <= data_i;
        head_hot_q   <= Bursts'(1) << data_i;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  assign head_o     = head_q;
  assign head_hot_o = head_hot_q;
  assign empty_o    = !head_valid_q;
  assign full_o     = head_valid_q && store_full;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_head_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_hot_q == (Bursts'(1) << head_q));

  a_head_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !store_empty |-> head_valid_q);
`endif

endmodule
