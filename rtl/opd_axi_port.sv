// =============================================================================
// opd_axi_port.sv : AXI4 slave port front end
// =============================================================================

module opd_axi_port
  import opd_pkg::*;
#(
    parameter type         axi_req_t  = opd_axi_req_t,
    parameter type         axi_rsp_t  = opd_axi_rsp_t,
    parameter int unsigned PortIdx    = 0,
    parameter int unsigned RobEntries = RobDepth,
    parameter int unsigned ReadBursts = PortBursts
) (
    input logic     clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input opd_cfg_t cfg_i,
    input logic     init_done_i,

    // AXI4 slave
    input  axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o,

    // Lines toward the arbiter
    output logic         rd_line_valid_o,
    output opd_rd_line_t rd_line_o,
    input  logic         rd_line_ready_i,
    output logic         wr_line_valid_o,
    output opd_wr_line_t wr_line_o,
    input  logic         wr_line_ready_i,

    // Returned lines
    input opd_rret_t rret_i,
    input logic      rret_next_valid_i,
    input opd_rtag_t rret_next_i,

    // Class lent to queued reads
    output opd_rd_lend_t rd_lend_o
);

  // ===========================================================================
  // Configuration copy
  // ===========================================================================

  // Only the address map and QoS fields are used here
  // verilator lint_off UNUSEDSIGNAL
  opd_cfg_t cfg_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= opd_regs_pkg::CfgReset;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // ===========================================================================
  // Ready enable
  // ===========================================================================

  // Registered, so every ready is low in reset whatever init_done_i does
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= init_done_i;
    end
  end

  // ===========================================================================
  // Read side
  // ===========================================================================

  logic                                        ar_ready;
  logic                                        alloc_valid;
  logic        [ BurstIdxW-1:0]                alloc_burst;
  logic        [   PortIdW-1:0]                alloc_tid;
  opd_axi_ax_t                                 alloc_ar;
  logic                                        alloc_decerr;
  logic        [   PortIds-1:0]                id_valid;
  logic        [   PortIds-1:0]                id_urgent;
  logic        [   PortIds-1:0][BurstIdxW-1:0] r_head;
  logic        [ReadBursts-1:0]                split_done;
  logic        [ReadBursts-1:0]                has_next;
  logic        [ReadBursts-1:0][BurstIdxW-1:0] next;
  logic                                        r_done;
  logic        [ BurstIdxW-1:0]                r_done_burst;
  logic                                        r_busy;
  logic        [ BurstIdxW-1:0]                r_burst;
  logic                                        r_starved;
  logic                                        r_lend;
  logic        [     RobIdxW:0]                rob_free;
  logic                                        rob_normal_room;
  logic        [   RobIdxW-1:0]                rob_slot;
  logic                                        grant;
  logic        [ BurstIdxW-1:0]                grant_burst;
  logic                                        grant_urgent;
  logic                                        early_slot_valid;
  logic        [   RobIdxW-1:0]                early_slot;
  opd_axi_r_t                                  r;
  logic        [ReadBursts-1:0]                older            [ReadBursts];
  logic                                        r_valid;

  opd_axi_rd_split #(
      .PortIdx   (PortIdx),
      .RobEntries(RobEntries),
      .Bursts    (ReadBursts)
  ) u_rd_split (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .map_i             (cfg_q.map),
      .qos_i             (cfg_q.qos),
      .enable_i          (enable_q),
      .ar_valid_i        (axi_req_i.ar_valid),
      .ar_i              (axi_req_i.ar),
      .ar_ready_o        (ar_ready),
      .alloc_valid_o     (alloc_valid),
      .alloc_burst_o     (alloc_burst),
      .alloc_tid_o       (alloc_tid),
      .alloc_ar_o        (alloc_ar),
      .alloc_decerr_o    (alloc_decerr),
      .id_valid_o        (id_valid),
      .id_urgent_o       (id_urgent),
      .r_head_o          (r_head),
      .split_done_o      (split_done),
      .has_next_o        (has_next),
      .next_o            (next),
      .r_done_i          (r_done),
      .r_done_burst_i    (r_done_burst),
      .r_busy_i          (r_busy),
      .r_burst_i         (r_burst),
      .r_starved_i       (r_starved),
      .r_lend_i          (r_lend),
      .older_i           (older),
      .rob_free_i        (rob_free),
      .rob_normal_room_i (rob_normal_room),
      .rob_slot_i        (rob_slot),
      .grant_o           (grant),
      .grant_burst_o     (grant_burst),
      .grant_urgent_o    (grant_urgent),
      .early_slot_valid_o(early_slot_valid),
      .early_slot_o      (early_slot),
      .rd_line_valid_o   (rd_line_valid_o),
      .rd_line_o         (rd_line_o),
      .rd_line_ready_i   (rd_line_ready_i),
      .rd_lend_o         (rd_lend_o)
  );

  opd_rob #(
      .PortIdx   (PortIdx),
      .RobEntries(RobEntries),
      .Bursts    (ReadBursts)
  ) u_rob (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (alloc_valid),
      .alloc_burst_i     (alloc_burst),
      .alloc_tid_i       (alloc_tid),
      .alloc_ar_i        (alloc_ar),
      .alloc_decerr_i    (alloc_decerr),
      .id_valid_i        (id_valid),
      .id_urgent_i       (id_urgent),
      .r_head_i          (r_head),
      .split_done_i      (split_done),
      .has_next_i        (has_next),
      .next_i            (next),
      .interleave_i      (!cfg_q.qos.interleave_off[PortIdx]),
      .grant_i           (grant),
      .grant_burst_i     (grant_burst),
      .grant_urgent_i    (grant_urgent),
      .early_slot_valid_i(early_slot_valid),
      .early_slot_i      (early_slot),
      .alloc_slot_o      (rob_slot),
      .free_o            (rob_free),
      .normal_room_o     (rob_normal_room),
      .r_done_o          (r_done),
      .r_done_burst_o    (r_done_burst),
      .r_busy_o          (r_busy),
      .r_burst_o         (r_burst),
      .r_starved_o       (r_starved),
      .r_lend_o          (r_lend),
      .older_o           (older),
      .rret_i            (rret_i),
      .rret_next_valid_i (rret_next_valid_i),
      .rret_next_i       (rret_next_i),
      .r_o               (r),
      .r_valid_o         (r_valid),
      .r_ready_i         (axi_req_i.r_ready)
  );

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic       aw_ready;
  logic       w_ready;
  logic       b_valid;
  opd_axi_b_t b;

  opd_axi_wr_split u_wr_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .map_i          (cfg_q.map),
      .enable_i       (enable_q),
      .aw_valid_i     (axi_req_i.aw_valid),
      .aw_i           (axi_req_i.aw),
      .aw_ready_o     (aw_ready),
      .w_valid_i      (axi_req_i.w_valid),
      .w_i            (axi_req_i.w),
      .w_ready_o      (w_ready),
      .b_valid_o      (b_valid),
      .b_o            (b),
      .b_ready_i      (axi_req_i.b_ready),
      .wr_line_valid_o(wr_line_valid_o),
      .wr_line_o      (wr_line_o),
      .wr_line_ready_i(wr_line_ready_i)
  );

  // ===========================================================================
  // Response struct
  // ===========================================================================

  always_comb begin
    axi_rsp_o          = '0;
    axi_rsp_o.aw_ready = aw_ready;
    axi_rsp_o.w_ready  = w_ready;
    axi_rsp_o.b        = b;
    axi_rsp_o.b_valid  = b_valid;
    axi_rsp_o.ar_ready = ar_ready;
    axi_rsp_o.r        = r;
    axi_rsp_o.r_valid  = r_valid;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned OutstandingW = 16;

  logic                    ar_fire;
  logic                    aw_fire;
  logic                    r_last_fire;
  logic                    b_fire;
  logic [OutstandingW-1:0] rd_open_q;
  logic [OutstandingW-1:0] wr_open_q;

  assign ar_fire     = axi_req_i.ar_valid && ar_ready;
  assign aw_fire     = axi_req_i.aw_valid && aw_ready;
  assign r_last_fire = r_valid && axi_req_i.r_ready && r.last;
  assign b_fire      = b_valid && axi_req_i.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_open_q <= '0;
      wr_open_q <= '0;
    end else begin
      rd_open_q <= rd_open_q + OutstandingW'(ar_fire) - OutstandingW'(r_last_fire);
      wr_open_q <= wr_open_q + OutstandingW'(aw_fire) - OutstandingW'(b_fire);
    end
  end

  // Responses only for accepted bursts
  a_r_has_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid |-> rd_open_q != '0);

  a_b_has_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid |-> wr_open_q != '0);

  a_never_exokay_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid |-> r.resp != AxiRespExOkay);

  a_never_exokay_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid |-> b.resp != AxiRespExOkay);

  a_quiet_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !enable_q |-> !ar_ready && !aw_ready && !w_ready);

  // Master side of the handshakes
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.ar_valid && !ar_ready |=> axi_req_i.ar_valid && $stable(
      axi_req_i.ar
  ));

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.aw_valid && !aw_ready |=> axi_req_i.aw_valid && $stable(
      axi_req_i.aw
  ));

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.w_valid && !w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ));
`endif

endmodule
