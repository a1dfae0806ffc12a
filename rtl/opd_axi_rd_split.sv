// =============================================================================
// opd_axi_rd_split.sv : AR acceptance and read burst split to lines
// =============================================================================

module opd_axi_rd_split
  import opd_pkg::*;
(
    input logic     clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input opd_map_t map_i,
    input logic     enable_i,

    // AXI read address
    input  logic        ar_valid_i,
    // The ROB keeps the ID, and lock, cache, prot and region do not change the access
    // verilator lint_off UNUSEDSIGNAL
    input  opd_axi_ax_t ar_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        ar_ready_o,

    // Burst record toward the ROB
    output logic burst_push_o,
    output logic burst_decerr_o,
    input  logic burst_full_i,

    // ROB slot allocation
    input  logic               rob_full_i,
    input  logic [RobIdxW-1:0] rob_slot_i,
    output logic               rob_alloc_o,

    // Line offer
    output logic         rd_line_valid_o,
    output opd_rd_line_t rd_line_o,
    input  logic         rd_line_ready_i
);

  localparam int unsigned ArDepth = 2;
  localparam int unsigned PageW = 12;
  localparam int unsigned VisitW = AxiLenW;
  localparam int unsigned WrapLineW = 3;

  typedef struct packed {
    logic [LineAddrW-1:0] start_line;
    logic [VisitW-1:0]    last_visit;
    logic [WrapLineW-1:0] wrap_lines;
    opd_axi_burst_e       burst;
    logic [AxiQosW-1:0]   qos;
  } split_t;

  // ===========================================================================
  // Acceptance
  // ===========================================================================

  logic                        ar_fire;
  logic                        ar_fifo_full;
  logic                        in_range;
  logic   [         PageW-1:0] size_mask;
  logic   [         PageW-1:0] aligned;
  logic   [PageW-LineOffW-1:0] last_beat_line;
  logic   [           PageW:0] wrap_bytes;
  split_t                      split_in;

  assign ar_ready_o = enable_i && !ar_fifo_full && !burst_full_i;
  assign ar_fire    = ar_valid_i && ar_ready_o;

  opd_line_range u_range (
      .map_i     (map_i),
      .line_i    (ar_i.addr[AxiAddrW-1:LineOffW]),
      .in_range_o(in_range)
  );

  assign burst_push_o = ar_fire;
  assign burst_decerr_o = !in_range;

  // Line count of the burst, computed once at acceptance
  assign size_mask = ~(PageW'('1) << ar_i.size);
  assign aligned = ar_i.addr[PageW-1:0] & ~size_mask;
  assign last_beat_line = (PageW - LineOffW)'((aligned + (PageW'(ar_i.len) << ar_i.size)) >>
                                               LineOffW);
  assign wrap_bytes = ((PageW + 1)'(ar_i.len) + 1'b1) << ar_i.size;

  always_comb begin
    split_in.start_line = ar_i.addr[AxiAddrW-1:LineOffW];
    split_in.burst      = ar_i.burst;
    split_in.qos        = ar_i.qos;
    split_in.wrap_lines = '0;
    unique case (ar_i.burst)
      AxiBurstFixed: split_in.last_visit = ar_i.len;
      AxiBurstWrap: begin
        // A wrap that starts inside a line visits that line twice
        if (wrap_bytes > (PageW + 1)'(LineBytes)) begin
          split_in.wrap_lines = WrapLineW'((wrap_bytes >> LineOffW) - 1'b1);
          split_in.last_visit = VisitW'(split_in.wrap_lines) + VisitW'(aligned[LineOffW-1:0] != '0);
        end else begin
          split_in.last_visit = '0;
        end
      end
      default: begin
        split_in.last_visit = VisitW'(last_beat_line - ar_i.addr[PageW-1:LineOffW]);
      end
    endcase
  end

  // ===========================================================================
  // Burst register
  // ===========================================================================

  logic   ar_fifo_empty;
  logic   ar_fifo_pop;
  split_t head;

  // Unused FIFO status outputs are left open
  // verilator lint_off PINCONNECTEMPTY
  opd_fifo #(
      .Width($bits(split_t)),
      .Depth(ArDepth)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ar_fire && in_range),
      .data_i (split_in),
      .full_o (ar_fifo_full),
      .pop_i  (ar_fifo_pop),
      .data_o (head),
      .empty_o(ar_fifo_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Line split
  // ===========================================================================

  logic                 started_q;
  logic [   VisitW-1:0] visit_q;
  logic [LineAddrW-1:0] line_q;
  logic [   VisitW-1:0] visit;
  logic [LineAddrW-1:0] line;
  logic [LineAddrW-1:0] next_line;
  logic                 last_line;
  logic                 grant;

  assign visit     = started_q ? visit_q : '0;
  assign line      = started_q ? line_q : head.start_line;
  assign last_line = (visit == head.last_visit);

  always_comb begin
    unique case (head.burst)
      AxiBurstFixed: next_line = line;
      AxiBurstWrap: begin
        next_line = line;
        next_line[WrapLineW-1:0] = (line[WrapLineW-1:0] & ~head.wrap_lines) |
                                   ((line[WrapLineW-1:0] + 1'b1) & head.wrap_lines);
      end
      default:       next_line = {line[LineAddrW-1:LineOffW], line[LineOffW-1:0] + 1'b1};
    endcase
  end

  assign rd_line_valid_o = !ar_fifo_empty && !rob_full_i;
  assign rd_line_o.addr  = line;
  assign rd_line_o.qos   = head.qos;
  assign rd_line_o.slot  = rob_slot_i;

  assign grant           = rd_line_valid_o && rd_line_ready_i;
  assign rob_alloc_o     = grant;
  assign ar_fifo_pop     = grant && last_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      visit_q   <= '0;
      line_q    <= '0;
    end else if (grant) begin
      started_q <= !last_line;
      visit_q   <= visit + 1'b1;
      line_q    <= next_line;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_line_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_line_valid_o && !rd_line_ready_i |=> rd_line_valid_o && $stable(
      rd_line_o
  ));

  a_ar_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> ar_i.size <= 3'($clog2(
      AxiStrbW
  )));

  a_ar_burst_type :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> ar_i.burst != 2'b11);

  a_ar_wrap_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_fire && ar_i.burst == AxiBurstWrap |->
      ar_i.len inside {8'd1, 8'd3, 8'd7, 8'd15});

  // INCR bursts stay inside one 4 KB page
  logic [AxiLenW+PageW:0] ar_last_byte;

  assign ar_last_byte = (AxiLenW + PageW + 1)'(aligned) +
                        ((AxiLenW + PageW + 1)'(ar_i.len) << ar_i.size);

  a_ar_no_4k_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_fire && ar_i.burst == AxiBurstIncr |-> ar_last_byte < (AxiLenW + PageW + 1)'(1 << PageW));
`endif

endmodule
