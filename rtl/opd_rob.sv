// =============================================================================
// opd_rob.sv : read reorder buffer and R channel
// =============================================================================

module opd_rob
  import opd_pkg::*;
#(
    parameter int unsigned PortIdx = 0
) (
    input logic clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Burst records in AR order
    input  logic        burst_push_i,
    // Only the fields that place the beats are kept
    // verilator lint_off UNUSEDSIGNAL
    input  opd_axi_ax_t burst_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        burst_decerr_i,
    output logic        burst_full_o,

    // Slot allocation
    input  logic               alloc_i,
    output logic [RobIdxW-1:0] alloc_slot_o,
    output logic               full_o,

    // Returned lines
    // Address, correctable flags and write index are not needed by a port
    // verilator lint_off UNUSEDSIGNAL
    input opd_rret_t rret_i,
    // verilator lint_on UNUSEDSIGNAL

    // AXI read data
    output opd_axi_r_t r_o,
    output logic       r_valid_o,
    input  logic       r_ready_i
);

  localparam int unsigned BurstDepth = RobDepth;
  localparam int unsigned PageW = 12;
  localparam int unsigned HalfW = LineW / 2;
  localparam int unsigned CountW = RobIdxW + 1;
  localparam int unsigned WordsPerHalf = BurstLen / 2;
  localparam int unsigned WrapMaskW = 9;

  typedef struct packed {
    logic [AxiIdW-1:0]    id;
    logic [PageW-1:0]     addr;
    logic [AxiLenW-1:0]   len;
    logic [2:0]           size;
    opd_axi_burst_e       burst;
    logic [WrapMaskW-1:0] wrap_mask;
    logic                 decerr;
  } burst_t;

  // Beat in flight from the ROB RAM to the output stage
  typedef struct packed {
    logic [AxiIdW-1:0] id;
    opd_axi_resp_e     resp;
    logic              last;
    logic              poison;
    logic              upper;
    logic              zero;
  } land_t;

  // ===========================================================================
  // Burst records
  // ===========================================================================

  burst_t burst_in;
  burst_t queued;
  logic   queued_empty;
  logic   queued_pop;
  burst_t head_q;
  logic   head_valid_q;
  logic   head_pop;

  assign burst_in.id = burst_i.id;
  assign burst_in.addr = burst_i.addr[PageW-1:0];
  assign burst_in.len = burst_i.len;
  assign burst_in.size = burst_i.size;
  assign burst_in.burst = burst_i.burst;
  assign burst_in.decerr = burst_decerr_i;

  // Bits below the beat size are zero in both wrap terms, so len << size is a
  // sufficient mask for the legal lengths 2, 4, 8 and 16
  assign burst_in.wrap_mask = (burst_i.burst == AxiBurstWrap) ?
      WrapMaskW'(PageW'(burst_i.len) << burst_i.size) : '0;

  // Unused FIFO status outputs are left open
  // verilator lint_off PINCONNECTEMPTY
  opd_fifo #(
      .Width($bits(burst_t)),
      .Depth(BurstDepth)
  ) u_burst_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (burst_push_i),
      .data_i (burst_in),
      .full_o (burst_full_o),
      .pop_i  (queued_pop),
      .data_o (queued),
      .empty_o(queued_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // The head register keeps the FIFO read mux out of the beat path
  assign queued_pop = !queued_empty && (!head_valid_q || head_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
    end else if (queued_pop) begin
      head_valid_q <= 1'b1;
      head_q       <= queued;
    end else if (head_pop) begin
      head_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic [ RobIdxW-1:0]      alloc_ptr_q;
  logic [ RobIdxW-1:0]      slot_q;
  logic [  CountW-1:0]      count_q;
  logic [RobDepth-1:0]      filled_q;
  logic [RobDepth-1:0][1:0] poison_q;
  logic                     rret_hit;
  logic [         1:0]      rret_poison;
  logic                     slot_free;

  assign rret_hit = rret_i.valid && (rret_i.tag.dst == DstPort) &&
                    (rret_i.tag.port == PortW'(PortIdx));

  assign rret_poison[0] = |rret_i.ue[WordsPerHalf-1:0];
  assign rret_poison[1] = |rret_i.ue[BurstLen-1:WordsPerHalf];

  assign alloc_slot_o = alloc_ptr_q;
  assign full_o = (count_q == CountW'(RobDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      slot_q      <= '0;
      count_q     <= '0;
    end else begin
      if (alloc_i) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (slot_free) begin
        slot_q <= slot_q + 1'b1;
      end
      if (alloc_i && !slot_free) begin
        count_q <= count_q + 1'b1;
      end else if (slot_free && !alloc_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // A slot freed in its fill cycle ends up empty
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
      poison_q <= '0;
    end else begin
      if (rret_hit) begin
        filled_q[rret_i.tag.slot] <= 1'b1;
        poison_q[rret_i.tag.slot] <= rret_poison;
      end
      if (slot_free) begin
        filled_q[slot_q] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Line storage
  // ===========================================================================

  logic                  read_lower;
  logic                  read_upper;
  logic [1:0][HalfW-1:0] ram_rdata;

  for (genvar h = 0; h < 2; h++) begin : g_half
    opd_ram_1r1w #(
        .Width(HalfW),
        .Depth(RobDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (rret_hit),
        .waddr_i(rret_i.tag.slot),
        .wdata_i(rret_i.data[h*HalfW+:HalfW]),
        .re_i   ((h == 0) ? read_lower : read_upper),
        .raddr_i(slot_q),
        .rdata_o(ram_rdata[h])
    );
  end

  // ===========================================================================
  // Beat sequencer
  // ===========================================================================

  logic               started_q;
  logic [  PageW-1:0] addr_q;
  logic [AxiLenW-1:0] left_q;
  logic [  PageW-1:0] addr;
  logic [AxiLenW-1:0] left;
  logic [  PageW-1:0] next_addr;
  logic [  PageW-1:0] after_addr;
  logic               next_new_line;
  logic               after_new_line;
  logic               first_line_end;
  logic               second_line_end;
  logic               slot_filled;

  assign addr = started_q ? addr_q : head_q.addr;
  assign left = started_q ? left_q : head_q.len;

  opd_axi_beat_step u_step_first (
      .addr_i     (addr),
      .size_i     (head_q.size),
      .burst_i    (head_q.burst),
      .wrap_mask_i(PageW'(head_q.wrap_mask)),
      .next_o     (next_addr),
      .new_line_o (next_new_line)
  );

  // The second beat of a bypass is computed beside the first, not after it, and
  // its line change is taken against the first beat below
  // verilator lint_off PINCONNECTEMPTY
  opd_axi_beat_step #(
      .Stride(2)
  ) u_step_second (
      .addr_i     (addr),
      .size_i     (head_q.size),
      .burst_i    (head_q.burst),
      .wrap_mask_i(PageW'(head_q.wrap_mask)),
      .next_o     (after_addr),
      .new_line_o ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign after_new_line  = (after_addr[PageW-1:LineOffW] != next_addr[PageW-1:LineOffW]);
  assign first_line_end  = (left == '0) || next_new_line;
  assign second_line_end = (left == AxiLenW'(1)) || after_new_line;
  assign slot_filled     = filled_q[slot_q];

  // ===========================================================================
  // Output stage occupancy
  // ===========================================================================

  logic             out_valid_q;
  logic             skid_valid_q;
  opd_axi_r_t       out_q;
  opd_axi_r_t       skid_q;
  logic             land_valid_q;
  land_t            land_q;
  logic             r_pop;
  logic       [1:0] kept;
  logic       [1:0] settled;

  assign r_pop   = out_valid_q && r_ready_i;
  assign kept    = 2'(out_valid_q) + 2'(skid_valid_q) - 2'(r_pop);
  assign settled = kept + 2'(land_valid_q);

  // ===========================================================================
  // Beat issue
  // ===========================================================================

  // A RAM beat lands one cycle after its read, so it needs a free place then
  logic       issue_ok;
  logic       issue_ram;
  logic       issue_zero;
  logic       bypass;
  logic       bypass_two;
  logic [1:0] advance;
  logic       burst_done;

  assign issue_ok = head_valid_q && (settled <= 2'd1);
  assign issue_ram = issue_ok && !head_q.decerr && slot_filled;
  assign issue_zero = issue_ok && head_q.decerr;

  // Bypass the RAM when the awaited line arrives and nothing is ahead of it
  assign bypass     = head_valid_q && !head_q.decerr && !slot_filled && rret_hit &&
                      (rret_i.tag.slot == slot_q) && !land_valid_q && (kept == 2'd0);
  assign bypass_two = bypass && !first_line_end;

  assign read_lower = issue_ram && !addr[LineOffW-1];
  assign read_upper = issue_ram && addr[LineOffW-1];

  always_comb begin
    advance    = 2'd0;
    burst_done = 1'b0;
    slot_free  = 1'b0;
    if (issue_ram || issue_zero || (bypass && !bypass_two)) begin
      advance    = 2'd1;
      burst_done = (left == '0);
      slot_free  = first_line_end && !head_q.decerr;
    end else if (bypass_two) begin
      advance    = 2'd2;
      burst_done = (left == AxiLenW'(1));
      slot_free  = second_line_end;
    end
  end

  assign head_pop = burst_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      addr_q    <= '0;
      left_q    <= '0;
    end else if (advance != 2'd0) begin
      started_q <= !burst_done;
      addr_q    <= (advance == 2'd2) ? after_addr : next_addr;
      left_q    <= left - AxiLenW'(advance);
    end
  end

  // ===========================================================================
  // Landing stage
  // ===========================================================================

  land_t land_in;

  always_comb begin
    land_in.id     = head_q.id;
    land_in.last   = (left == '0);
    land_in.upper  = addr[LineOffW-1];
    land_in.zero   = head_q.decerr;
    land_in.poison = !head_q.decerr && poison_q[slot_q][addr[LineOffW-1]];
    if (head_q.decerr) begin
      land_in.resp = AxiRespDecErr;
    end else if (land_in.poison) begin
      land_in.resp = AxiRespSlvErr;
    end else begin
      land_in.resp = AxiRespOkay;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= 1'b0;
      land_q       <= '0;
    end else begin
      land_valid_q <= issue_ram || issue_zero;
      if (issue_ram || issue_zero) begin
        land_q <= land_in;
      end
    end
  end

  // ===========================================================================
  // Beats entering the output stage
  // ===========================================================================

  opd_axi_r_t       land_beat;
  opd_axi_r_t       bypass_first;
  opd_axi_r_t       bypass_second;
  opd_axi_r_t       enter_first;
  logic       [1:0] enter_count;
  logic             first_poison;
  logic             second_poison;

  always_comb begin
    land_beat.id   = land_q.id;
    land_beat.resp = land_q.resp;
    land_beat.last = land_q.last;
    land_beat.user = AxiUserW'(land_q.poison);
    land_beat.data = land_q.zero ? '0 : ram_rdata[land_q.upper];
  end

  assign first_poison  = rret_poison[addr[LineOffW-1]];
  assign second_poison = rret_poison[next_addr[LineOffW-1]];

  always_comb begin
    bypass_first.id    = head_q.id;
    bypass_first.data  = rret_i.data[addr[LineOffW-1]*HalfW+:HalfW];
    bypass_first.resp  = first_poison ? AxiRespSlvErr : AxiRespOkay;
    bypass_first.last  = (left == '0);
    bypass_first.user  = AxiUserW'(first_poison);

    bypass_second.id   = head_q.id;
    bypass_second.data = rret_i.data[next_addr[LineOffW-1]*HalfW+:HalfW];
    bypass_second.resp = second_poison ? AxiRespSlvErr : AxiRespOkay;
    bypass_second.last = (left == AxiLenW'(1));
    bypass_second.user = AxiUserW'(second_poison);
  end

  assign enter_first = land_valid_q ? land_beat : bypass_first;
  assign enter_count = 2'(land_valid_q) + 2'(bypass) + 2'(bypass_two);

  // ===========================================================================
  // R output register and skid
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      unique case (kept)
        2'd0: begin
          out_valid_q  <= (enter_count != 2'd0);
          skid_valid_q <= (enter_count == 2'd2);
        end
        2'd1: begin
          out_valid_q  <= 1'b1;
          skid_valid_q <= (enter_count != 2'd0);
        end
        default: begin
          out_valid_q  <= 1'b1;
          skid_valid_q <= 1'b1;
        end
      endcase
    end
  end

  // Beat payload is data and needs no reset
  always_ff @(posedge clk_i) begin
    unique case (kept)
      2'd0: begin
        out_q  <= enter_first;
        skid_q <= bypass_second;
      end
      2'd1: begin
        if (r_pop) begin
          out_q <= skid_q;
        end
        skid_q <= enter_first;
      end
      default: begin
      end
    endcase
  end

  assign r_valid_o = out_valid_q;
  assign r_o       = out_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [RobDepth-1:0] allocated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
    end else begin
      if (alloc_i) begin
        allocated_q[alloc_ptr_q] <= 1'b1;
      end
      if (slot_free) begin
        allocated_q[slot_q] <= 1'b0;
      end
    end
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !full_o);

  a_alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !allocated_q[alloc_ptr_q]);

  a_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_free |-> allocated_q[slot_q] && (count_q != '0));

  a_free_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_free |-> slot_filled || bypass);

  a_return_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rret_hit |-> allocated_q[rret_i.tag.slot] && !filled_q[rret_i.tag.slot]);

  a_output_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (3'(kept) + 3'(enter_count)) <= 3'd2);

  a_bypass_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass |-> !issue_ram && !issue_zero);

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_o && !r_ready_i |=> r_valid_o && $stable(
      r_o
  ));

  a_skid_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> out_valid_q);
`endif

endmodule
