// =============================================================================
// opd_port_arb.sv : port line arbiter with QoS and regulators
// =============================================================================

module opd_port_arb
  import opd_pkg::*;
#(
    parameter int unsigned RdqEntries = RdqDepth,
    parameter int unsigned WrqEntries = WrqDepth
) (
    input logic     clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input opd_cfg_t cfg_i,

    // Lines from the ports
    input  logic         [NumPorts-1:0] rd_line_valid_i,
    input  opd_rd_line_t [NumPorts-1:0] rd_line_i,
    output logic         [NumPorts-1:0] rd_line_ready_o,
    input  logic         [NumPorts-1:0] wr_line_valid_i,
    input  opd_wr_line_t [NumPorts-1:0] wr_line_i,
    output logic         [NumPorts-1:0] wr_line_ready_o,

    // Scrub reads
    input  logic                 scrub_valid_i,
    input  logic [LineAddrW-1:0] scrub_addr_i,
    output logic                 scrub_ready_o,

    // Scrub writebacks, zero-strobe writes
    input  logic                 scrub_wr_valid_i,
    input  logic [LineAddrW-1:0] scrub_wr_addr_i,
    output logic                 scrub_wr_ready_o,

    // Queue state
    input logic [QIdxW:0] rq_free_i,
    input logic [QIdxW:0] wq_free_i,
    input logic           wdb_stall_i,

    // Queue insertion
    output logic                        rq_ins_valid_o,
    output opd_rq_ins_t                 rq_ins_o,
    output logic                        wq_ins_valid_o,
    output opd_wq_ins_t                 wq_ins_o,
    output logic        [    LineW-1:0] wq_ins_data_o,
    output logic        [LineStrbW-1:0] wq_ins_strb_o
);

  // ===========================================================================
  // Configuration copy
  // ===========================================================================

  // Only the map, QoS and regulator fields are used here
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

  localparam int unsigned TokenW = 8;
  localparam int unsigned FracW = 8;
  localparam int unsigned BucketW = 1 + TokenW + FracW;

  // ===========================================================================
  // Address map per offered line
  // ===========================================================================

  opd_daddr_t [NumPorts-1:0] rd_daddr;
  opd_daddr_t [NumPorts-1:0] wr_daddr;
  opd_daddr_t                scrub_daddr;
  opd_daddr_t                scrub_wr_daddr;

  for (genvar p = 0; p < NumPorts; p++) begin : g_map
    opd_addr_map u_rd_map (
        .map_i  (cfg_q.map),
        .line_i (rd_line_i[p].addr),
        .daddr_o(rd_daddr[p])
    );

    opd_addr_map u_wr_map (
        .map_i  (cfg_q.map),
        .line_i (wr_line_i[p].addr),
        .daddr_o(wr_daddr[p])
    );
  end

  opd_addr_map u_scrub_map (
      .map_i  (cfg_q.map),
      .line_i (scrub_addr_i),
      .daddr_o(scrub_daddr)
  );

  opd_addr_map u_scrub_wr_map (
      .map_i  (cfg_q.map),
      .line_i (scrub_wr_addr_i),
      .daddr_o(scrub_wr_daddr)
  );

  // ===========================================================================
  // Classes and regulator budget
  // ===========================================================================

  logic [NumPorts-1:0]              rd_urgent;
  logic [NumPorts-1:0]              wr_urgent;
  logic [NumPorts-1:0]              in_budget;
  logic [NumPorts-1:0][BucketW-1:0] bucket_q;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      rd_urgent[p] = rd_line_i[p].urgent;
      wr_urgent[p] = (cfg_q.qos.urgent_port_en && (cfg_q.qos.urgent_port == PortW'(p))) ||
                     (cfg_q.qos.qos_en && (wr_line_i[p].qos > cfg_q.qos.qos_thresh));
      in_budget[p] = !cfg_q.regul[p].enable ||
                     (!bucket_q[p][BucketW-1] && (bucket_q[p][BucketW-2:FracW] != '0));
    end
  end

  // ===========================================================================
  // Age of the offered read lines
  // ===========================================================================

  // A port holds the age field of a line that waits, so the arbiter counts the
  // waiting cycles itself. The aged flags and the age order are registered and
  // cover only lines that were already offered in the cycle before, which
  // keeps the age compares off the path from the grant to rq_ins.
  logic [NumPorts-1:0]               rd_held_q;
  logic [NumPorts-1:0][    AgeW-1:0] rd_age_q;
  logic [NumPorts-1:0]               rd_aged_q;
  logic [NumPorts-1:0][NumPorts-1:0] rd_older_q;
  logic [NumPorts-1:0][    AgeW-1:0] rd_age;
  logic [NumPorts-1:0][    AgeW-1:0] rd_age_next;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      rd_age[p]      = rd_held_q[p] ? rd_age_q[p] : rd_line_i[p].age;
      rd_age_next[p] = rd_age[p] + AgeW'(rd_age[p] != '1);
    end
  end

  // ===========================================================================
  // Read grant
  // ===========================================================================

  logic                rq_urgent_ok;
  logic                rq_normal_ok;
  logic [NumPorts-1:0] rd_req_urgent;
  logic [NumPorts-1:0] rd_req_budget;
  logic [NumPorts-1:0] rd_req_aged;
  logic                scrub_gnt;

  assign rq_urgent_ok  = (rq_free_i != '0);
  assign rq_normal_ok  = (rq_free_i > (QIdxW + 1)'(UrgentRsv));

  assign rd_req_urgent = rd_line_valid_i & rd_urgent & {NumPorts{rq_urgent_ok}};
  assign rd_req_budget = rd_line_valid_i & ~rd_urgent & in_budget & {NumPorts{rq_normal_ok}};
  assign rd_req_aged   = rd_req_budget & rd_held_q & rd_aged_q;

  // Scrub reads go first, one line per due scrub
  assign scrub_gnt     = scrub_valid_i && rq_normal_ok;
  assign scrub_ready_o = scrub_gnt;

  // One pick per class
  logic [NumPorts-1:0] rd_gnt_urgent;
  logic [NumPorts-1:0] rd_gnt_normal;
  logic [NumPorts-1:0] rd_gnt_young;
  logic [NumPorts-1:0] rd_gnt_aged;
  logic [   PortW-1:0] rd_idx_urgent;
  logic [   PortW-1:0] rd_idx_normal;
  logic [   PortW-1:0] rd_idx_young;
  logic [   PortW-1:0] rd_idx_aged;
  logic [   PortW-1:0] rd_ptr_urgent_q;
  logic [   PortW-1:0] rd_ptr_normal_q;
  logic                rd_any_urgent;
  logic                rd_any_normal;
  logic                rd_any_aged;

  opd_rr_pick #(
      .Num(NumPorts)
  ) u_rd_pick_urgent (
      .req_i(rd_req_urgent),
      .ptr_i(rd_ptr_urgent_q),
      .gnt_o(rd_gnt_urgent),
      .idx_o(rd_idx_urgent),
      .any_o(rd_any_urgent)
  );

  opd_rr_pick #(
      .Num(NumPorts)
  ) u_rd_pick_normal (
      .req_i(rd_req_budget),
      .ptr_i(rd_ptr_normal_q),
      .gnt_o(rd_gnt_young),
      .idx_o(rd_idx_young),
      .any_o(rd_any_normal)
  );

  // Oldest aged line
  always_comb begin
    rd_gnt_aged = '0;
    rd_idx_aged = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      rd_gnt_aged[p] = rd_req_aged[p];
      for (int unsigned k = 0; k < NumPorts; k++) begin
        if (k != p) begin
          rd_gnt_aged[p] &= !rd_req_aged[k] || rd_older_q[p][k];
        end
      end
      rd_idx_aged |= PortW'(p) & {PortW{rd_gnt_aged[p]}};
    end
  end

  assign rd_any_aged   = (rd_req_aged != '0);

  assign rd_gnt_normal = rd_any_aged ? rd_gnt_aged : rd_gnt_young;
  assign rd_idx_normal = rd_any_aged ? rd_idx_aged : rd_idx_young;

  // An urgent grant that passes over a waiting normal line hands the next
  // contested cycle to the normal class, which bounds the wait of both classes.
  logic                rd_turn_q;
  logic                rd_sel_urgent;
  logic                rd_sel_normal;
  logic [NumPorts-1:0] rd_gnt;
  logic [   PortW-1:0] rd_gnt_idx;
  logic                rd_any;

  assign rd_sel_urgent = !scrub_gnt && rd_any_urgent && !(rd_turn_q && rd_any_normal);
  assign rd_sel_normal = !scrub_gnt && rd_any_normal && (rd_turn_q || !rd_any_urgent);

  assign rd_gnt = (rd_gnt_urgent & {NumPorts{rd_sel_urgent}}) |
                  (rd_gnt_normal & {NumPorts{rd_sel_normal}});
  assign rd_gnt_idx = (rd_idx_urgent & {PortW{rd_sel_urgent}}) |
                      (rd_idx_normal & {PortW{rd_sel_normal}});
  assign rd_any = rd_sel_urgent || rd_sel_normal;

  assign rd_line_ready_o = rd_gnt;
  assign rq_ins_valid_o = rd_any || scrub_gnt;

  // The read insertion is an AND-OR over the one-hot grant, because the
  // grant settles last and the queue compares the address in the same cycle
  opd_daddr_t               rd_gnt_daddr;
  logic       [RobIdxW-1:0] rd_gnt_slot;
  logic       [PortIdW-1:0] rd_gnt_tid;
  logic       [   AgeW-1:0] rd_gnt_age;

  always_comb begin
    rd_gnt_daddr = '0;
    rd_gnt_slot  = '0;
    rd_gnt_tid   = '0;
    rd_gnt_age   = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      rd_gnt_daddr |= rd_daddr[p] & {$bits(opd_daddr_t) {rd_gnt[p]}};
      rd_gnt_slot |= rd_line_i[p].slot & {RobIdxW{rd_gnt[p]}};
      rd_gnt_tid |= rd_line_i[p].tid & {PortIdW{rd_gnt[p]}};
      rd_gnt_age |= rd_age[p] & {AgeW{rd_gnt[p]}};
    end
  end

  always_comb begin
    rq_ins_o.daddr = scrub_daddr;
    rq_ins_o.cls   = ClsScrub;
    rq_ins_o.port  = '0;
    rq_ins_o.slot  = '0;
    rq_ins_o.tid   = '0;
    rq_ins_o.age   = '0;
    if (rd_any) begin
      rq_ins_o.daddr = rd_gnt_daddr;
      rq_ins_o.cls   = rd_sel_urgent ? ClsUrgent : ClsNormal;
      rq_ins_o.port  = rd_gnt_idx;
      rq_ins_o.slot  = rd_gnt_slot;
      rq_ins_o.tid   = rd_gnt_tid;
      rq_ins_o.age   = rd_gnt_age;
    end
  end

  // ===========================================================================
  // Write grant
  // ===========================================================================

  logic                wq_ok;
  logic [NumPorts-1:0] wr_req_urgent;
  logic [NumPorts-1:0] wr_req_budget;
  logic                scrub_wr_gnt;

  assign wq_ok            = (wq_free_i != '0) && !wdb_stall_i;

  assign wr_req_urgent    = wr_line_valid_i & wr_urgent & {NumPorts{wq_ok}};
  assign wr_req_budget    = wr_line_valid_i & ~wr_urgent & in_budget & {NumPorts{wq_ok}};

  // Scrub writebacks go first
  assign scrub_wr_gnt     = scrub_wr_valid_i && wq_ok;
  assign scrub_wr_ready_o = scrub_wr_gnt;

  // One pick per class
  logic [NumPorts-1:0] wr_gnt_urgent;
  logic [NumPorts-1:0] wr_gnt_normal;
  logic [   PortW-1:0] wr_idx_urgent;
  logic [   PortW-1:0] wr_idx_normal;
  logic [   PortW-1:0] wr_ptr_urgent_q;
  logic [   PortW-1:0] wr_ptr_normal_q;
  logic                wr_any_urgent;
  logic                wr_any_normal;

  opd_rr_pick #(
      .Num(NumPorts)
  ) u_wr_pick_urgent (
      .req_i(wr_req_urgent),
      .ptr_i(wr_ptr_urgent_q),
      .gnt_o(wr_gnt_urgent),
      .idx_o(wr_idx_urgent),
      .any_o(wr_any_urgent)
  );

  opd_rr_pick #(
      .Num(NumPorts)
  ) u_wr_pick_normal (
      .req_i(wr_req_budget),
      .ptr_i(wr_ptr_normal_q),
      .gnt_o(wr_gnt_normal),
      .idx_o(wr_idx_normal),
      .any_o(wr_any_normal)
  );

  // Class turn
  logic                wr_turn_q;
  logic                wr_sel_urgent;
  logic                wr_sel_normal;
  logic [NumPorts-1:0] wr_gnt;
  logic [   PortW-1:0] wr_gnt_idx;
  logic                wr_any;

  assign wr_sel_urgent = !scrub_wr_gnt && wr_any_urgent && !(wr_turn_q && wr_any_normal);
  assign wr_sel_normal = !scrub_wr_gnt && wr_any_normal && (wr_turn_q || !wr_any_urgent);

  assign wr_gnt = (wr_gnt_urgent & {NumPorts{wr_sel_urgent}}) |
                  (wr_gnt_normal & {NumPorts{wr_sel_normal}});
  assign wr_gnt_idx = (wr_idx_urgent & {PortW{wr_sel_urgent}}) |
                      (wr_idx_normal & {PortW{wr_sel_normal}});
  assign wr_any = wr_sel_urgent || wr_sel_normal;

  assign wr_line_ready_o = wr_gnt;
  assign wq_ins_valid_o = wr_any || scrub_wr_gnt;

  // One-hot select keeps the 512-bit data path a flat AND-OR
  always_comb begin
    wq_ins_data_o = '0;
    wq_ins_strb_o = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      wq_ins_data_o |= wr_line_i[p].data & {LineW{wr_gnt[p]}};
      wq_ins_strb_o |= wr_line_i[p].strb & {LineStrbW{wr_gnt[p]}};
    end
  end

  always_comb begin
    wq_ins_o.daddr   = scrub_wr_daddr;
    wq_ins_o.cls     = ClsScrub;
    wq_ins_o.partial = 1'b1;
    wq_ins_o.port    = '0;
    if (wr_any) begin
      wq_ins_o.daddr   = wr_daddr[wr_gnt_idx];
      wq_ins_o.cls     = wr_sel_urgent ? ClsUrgent : ClsNormal;
      wq_ins_o.partial = !(&wr_line_i[wr_gnt_idx].strb);
      wq_ins_o.port    = wr_gnt_idx;
    end
  end

  // ===========================================================================
  // Round-robin pointers and class turns
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_urgent_q <= '0;
      rd_ptr_normal_q <= '0;
      wr_ptr_urgent_q <= '0;
      wr_ptr_normal_q <= '0;
      rd_turn_q       <= 1'b0;
      wr_turn_q       <= 1'b0;
    end else begin
      if (rd_sel_urgent) begin
        rd_ptr_urgent_q <= rd_idx_urgent + 1'b1;
      end
      if (rd_sel_normal) begin
        rd_ptr_normal_q <= rd_idx_normal + 1'b1;
      end
      if (wr_sel_urgent) begin
        wr_ptr_urgent_q <= wr_idx_urgent + 1'b1;
      end
      if (wr_sel_normal) begin
        wr_ptr_normal_q <= wr_idx_normal + 1'b1;
      end

      if (rd_sel_normal) begin
        rd_turn_q <= 1'b0;
      end else if (rd_sel_urgent && rd_any_normal) begin
        rd_turn_q <= 1'b1;
      end
      if (wr_sel_normal) begin
        wr_turn_q <= 1'b0;
      end else if (wr_sel_urgent && wr_any_normal) begin
        wr_turn_q <= 1'b1;
      end
    end
  end

  // Held line ages and their order, ties to the lower port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_held_q  <= '0;
      rd_age_q   <= '0;
      rd_aged_q  <= '0;
      rd_older_q <= '0;
    end else begin
      rd_held_q <= rd_line_valid_i & ~rd_gnt;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (rd_line_valid_i[p]) begin
          rd_age_q[p]  <= rd_age_next[p];
          rd_aged_q[p] <= rd_age_next[p] >= cfg_q.age.read;
        end
        for (int unsigned k = 0; k < NumPorts; k++) begin
          rd_older_q[p][k] <= (p < k) ? (rd_age_next[p] >= rd_age_next[k]) :
                                        (rd_age_next[p] > rd_age_next[k]);
        end
      end
    end
  end

  // ===========================================================================
  // Token buckets
  // ===========================================================================

  logic [NumPorts-1:0][BucketW-1:0] bucket_d;

  // A port granted a read and a write on its last line goes one line into
  // debt, which the next fills repay, so the long-run rate still holds.
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      logic signed [BucketW:0] filled;
      logic signed [BucketW:0] limit;
      logic signed [BucketW:0] cost;
      logic        [      1:0] used;

      limit = signed'({2'b00, cfg_q.regul[p].burst, FracW'(0)});
      filled = signed'({bucket_q[p][BucketW-1], bucket_q[p]}) +
               signed'((BucketW + 1)'(cfg_q.regul[p].rate));
      if (filled > limit) begin
        filled = limit;
      end
      used = 2'(rd_gnt[p] && !rd_urgent[p]) + 2'(wr_gnt[p] && !wr_urgent[p]);
      cost = signed'({(TokenW + 2)'(used), FracW'(0)});
      if (!cfg_q.regul[p].enable) begin
        bucket_d[p] = limit[BucketW-1:0];
      end else begin
        bucket_d[p] = BucketW'(filled - cost);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_q <= '0;
    end else begin
      bucket_q <= bucket_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rd_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_gnt));

  a_wr_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_gnt));

  a_rd_gnt_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_gnt & ~rd_line_valid_i) == '0);

  a_wr_gnt_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_gnt & ~wr_line_valid_i) == '0);

  a_rq_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rq_ins_valid_o |-> rq_free_i != '0);

  a_rq_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rq_ins_valid_o && rq_ins_o.cls != ClsUrgent |-> rq_free_i > (QIdxW + 1)'(UrgentRsv));

  a_wq_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wq_ins_valid_o |-> wq_free_i != '0 && !wdb_stall_i);

  a_free_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rq_free_i <= (QIdxW + 1)'(RdqEntries) && wq_free_i <= (QIdxW + 1)'(WrqEntries));

  a_rd_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rd_sel_urgent && rd_sel_normal) && !(scrub_gnt && rd_any));

  a_wr_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wr_sel_urgent && wr_sel_normal) && !(scrub_wr_gnt && wr_any));

  // Scrub requests with room
  a_scrub_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_valid_i && rq_normal_ok |-> scrub_ready_o);

  a_scrub_wr_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_wr_valid_i && wq_ok |-> scrub_wr_ready_o);

  // Lost cycles of a waiting line
  // A line is passed over in at most 2 NumPorts - 1 cycles in which it could enter and no
  // scrub request does. The count restarts when the line leaves its class or budget, since
  // the pointers can then move past it. The count of a normal line restarts while an aged
  // line could enter, because aged lines go first, oldest first.
  localparam int unsigned PassW = $clog2(2 * NumPorts + 1);
  localparam int unsigned PassMax = 2 * NumPorts - 1;

  logic [NumPorts-1:0] rd_wait_urgent;
  logic [NumPorts-1:0] rd_wait_normal;
  logic [NumPorts-1:0] wr_wait_urgent;
  logic [NumPorts-1:0] wr_wait_normal;
  logic [NumPorts-1:0][PassW-1:0] rd_pass_urgent_q;
  logic [NumPorts-1:0][PassW-1:0] rd_pass_normal_q;
  logic [NumPorts-1:0][PassW-1:0] wr_pass_urgent_q;
  logic [NumPorts-1:0][PassW-1:0] wr_pass_normal_q;

  assign rd_wait_urgent = rd_line_valid_i & rd_urgent & ~rd_gnt;
  assign rd_wait_normal = rd_line_valid_i & ~rd_urgent & in_budget & ~rd_gnt &
                          {NumPorts{rd_req_aged == '0}};
  assign wr_wait_urgent = wr_line_valid_i & wr_urgent & ~wr_gnt;
  assign wr_wait_normal = wr_line_valid_i & ~wr_urgent & in_budget & ~wr_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pass_urgent_q <= '0;
      rd_pass_normal_q <= '0;
      wr_pass_urgent_q <= '0;
      wr_pass_normal_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (!rd_wait_urgent[p]) begin
          rd_pass_urgent_q[p] <= '0;
        end else if (rd_req_urgent[p] && !scrub_gnt) begin
          rd_pass_urgent_q[p] <= rd_pass_urgent_q[p] + 1'b1;
        end
        if (!rd_wait_normal[p]) begin
          rd_pass_normal_q[p] <= '0;
        end else if (rd_req_budget[p] && !scrub_gnt) begin
          rd_pass_normal_q[p] <= rd_pass_normal_q[p] + 1'b1;
        end
        if (!wr_wait_urgent[p]) begin
          wr_pass_urgent_q[p] <= '0;
        end else if (wr_req_urgent[p] && !scrub_wr_gnt) begin
          wr_pass_urgent_q[p] <= wr_pass_urgent_q[p] + 1'b1;
        end
        if (!wr_wait_normal[p]) begin
          wr_pass_normal_q[p] <= '0;
        end else if (wr_req_budget[p] && !scrub_wr_gnt) begin
          wr_pass_normal_q[p] <= wr_pass_normal_q[p] + 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_pass
    a_rd_urgent_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_pass_urgent_q[p] <= PassW'(PassMax));

    a_rd_normal_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_pass_normal_q[p] <= PassW'(PassMax));

    a_wr_urgent_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_pass_urgent_q[p] <= PassW'(PassMax));

    a_wr_normal_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_pass_normal_q[p] <= PassW'(PassMax));
  end

  // A normal grant with aged lines waiting goes to the oldest of them
  for (genvar p = 0; p < NumPorts; p++) begin : g_aged
    for (genvar k = 0; k < NumPorts; k++) begin : g_other
      if (k != p) begin : g_pair
        a_rd_oldest_first :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          rd_sel_normal && rd_req_aged[k] && rd_gnt[p] |-> rd_req_aged[p] && rd_age[p] >= rd_age[k]);
      end
    end
  end

  a_normal_in_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (((rd_gnt & ~rd_urgent) | (wr_gnt & ~wr_urgent)) & ~in_budget) == '0);
`endif

endmodule
