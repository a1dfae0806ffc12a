// =============================================================================
// opd_cmd_history.sv : circular record of issued command bundles
// =============================================================================

module opd_cmd_history
  import opd_pkg::*;
#(
  // verilog_format: off
  localparam int unsigned IndexW = $clog2(HistDepth),
  localparam int unsigned StampW = 16
  // verilog_format: on
) (
  input logic clk_i,
  // rst_ni also disables the assertions, which Verilator counts as a synchronous use
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Bundle in issue, appended when append_i is high
  input opd_bundle_t issue_i,
  input logic        append_i,

  // Record rewritten with the stamp of the next cycle, in which its last
  // replayed command issues
  input logic                     update_i,
  input logic        [IndexW-1:0] update_index_i,
  input opd_bundle_t              update_bundle_i,

  // Next record to be appended
  output logic [IndexW-1:0] head_o,

  // Read, data valid the cycle after read_i and held until the next read
  input  logic                     read_i,
  input  logic        [IndexW-1:0] read_index_i,
  output opd_bundle_t              read_bundle_o,
  output logic        [StampW-1:0] read_stamp_o
);

  // The stamp is the cycle in which the bundle was in issue_i
  typedef struct packed {
    logic [StampW-1:0] stamp;
    opd_bundle_t       bundle;
  } record_t;

  logic    [StampW-1:0] cycle_q;
  logic    [IndexW-1:0] head_q;
  logic                 write;
  logic                 has_command;
  logic    [IndexW-1:0] write_index;
  record_t              write_record;
  record_t              read_record;

  // ===========================================================================
  // Append and update
  // ===========================================================================

  // A bundle whose only command is a forward sends nothing, so it is not kept
  assign has_command = (issue_i.cas.valid && issue_i.cas.kind != CasFwd) || issue_i.act.valid ||
                       (issue_i.mc.cmd != McNone);
  assign write = (append_i && has_command) || update_i;

  always_comb begin
    if (update_i) begin
      write_index         = update_index_i;
      write_record.stamp  = cycle_q + StampW'(1);
      write_record.bundle = update_bundle_i;
    end else begin
      write_index         = head_q;
      write_record.stamp  = cycle_q;
      write_record.bundle = issue_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      head_q  <= '0;
    end else begin
      cycle_q <= cycle_q + StampW'(1);
      if (append_i && has_command) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  assign head_o = head_q;

  // ===========================================================================
  // Storage
  // ===========================================================================

  opd_ram_1r1w #(
    .Width($bits(record_t)),
    .Depth(HistDepth)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (write),
    .waddr_i(write_index),
    .wdata_i(write_record),
    .re_i   (read_i),
    .raddr_i(read_index_i),
    .rdata_o(read_record)
  );

  assign read_bundle_o = read_record.bundle;
  assign read_stamp_o  = read_record.stamp;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(append_i && update_i));

  a_head_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    append_i && has_command |=> head_q == $past(head_q) + 1'b1);

  a_head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(append_i && has_command) |=> $stable(head_q));
`endif
// verilog_format: on

endmodule
