// =============================================================================
// opd_rd_path.sv : in-flight reads, DBI decode, ECC correct and return
// =============================================================================

module opd_rd_path
  import opd_pkg::*;
#(
  parameter int unsigned FwdDepth = 16
) (
  input logic        clk_i,
  // rst_ni also disables the assertions, which Verilator counts as a synchronous use
  // verilator lint_off SYNCASYNCNET
  input logic        rst_ni,
  // verilator lint_on SYNCASYNCNET
  // Only the PHY latencies and the read DBI enable are used here
  // verilator lint_off UNUSEDSIGNAL
  input opd_cfg_t    cfg_i,
  input opd_bundle_t issue_i,
  // verilator lint_on UNUSEDSIGNAL

  // DFI read data
  output logic [DfiPhases-1:0]               dfi_rddata_en_o,
  input  logic [DfiPhases-1:0]               dfi_rddata_valid_i,
  input  logic [DfiPhases-1:0][DfiDataW-1:0] dfi_rddata_i,
  input  logic [DfiPhases-1:0][ DfiDbiW-1:0] dfi_rddata_dbi_n_i,

  // Forwarded line from the write path
  input logic                 fwd_valid_i,
  input logic [CodeLineW-1:0] fwd_data_i,

  // Alert mark, one cycle after the first low ALERT_n sample
  input logic lost_mark_i,

  // Returned lines, per port and for merge and scrub, and ECC events
  output opd_rret_t    [NumPorts-1:0] port_rret_o,
  output opd_rret_t                   rret_o,
  output logic                        rret_next_valid_o,
  output opd_rtag_t                   rret_next_o,
  output opd_ecc_evt_t                ecc_evt_o,

  // No read in flight or in the return pipeline
  output logic idle_o
);

  // ===========================================================================
  // Configuration copy
  // ===========================================================================

  // Only the PHY and feature fields are used here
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
  // Parameters and types
  // ===========================================================================

  localparam int unsigned MaxCasLat = 1 + ((2 ** LatW + 2) >> 2);
  localparam int unsigned MaxRdRet = MaxCasLat + (2 ** $bits(cfg_q.phy.phy_rdlat)) - 1;
  localparam int unsigned LatCntW = $clog2(MaxRdRet + 1);
  localparam int unsigned TimeW = 8;
  localparam int unsigned FlightPtrW = $clog2(InflightDepth);
  localparam int unsigned FlightCntW = $clog2(InflightDepth + 1);
  localparam int unsigned FwdPtrW = $clog2(FwdDepth);
  localparam int unsigned FwdCntW = $clog2(FwdDepth + 1);
  localparam int unsigned MinWrEn = 3;
  localparam int unsigned HoldDepth = 16;
  localparam int unsigned HoldPtrW = $clog2(HoldDepth);
  localparam int unsigned RawLineW = CodeLineW + DbiLineW;

  // ret is the cycle of the DFI data, rel the cycle the line moves on
  typedef struct packed {
    opd_rtag_t        tag;
    opd_daddr_t       daddr;
    logic             fwd;
    logic [TimeW-1:0] stamp;
    logic [TimeW-1:0] ret;
    logic [TimeW-1:0] rel;
  } flight_t;

  function automatic logic [FlightPtrW-1:0] flight_ptr_inc(logic [FlightPtrW-1:0] ptr);
    return (ptr == FlightPtrW'(InflightDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [FwdPtrW-1:0] fwd_ptr_inc(logic [FwdPtrW-1:0] ptr);
    return (ptr == FwdPtrW'(FwdDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ===========================================================================
  // Read latencies
  // ===========================================================================

  logic [     LatW:0] rd_lat_sum;
  logic [     LatW:0] wr_lat_sum;
  logic [LatCntW-1:0] rd_en_lat;
  logic [LatCntW-1:0] rd_ret_lat;
  logic [LatCntW-1:0] wr_en_lat;
  logic [LatCntW-1:0] rd_en_pos_q;
  logic [LatCntW-1:0] rd_ret_q;
  logic [LatCntW-1:0] wr_en_q;
  logic [  TimeW-1:0] window_q;
  logic [  TimeW-1:0] hold_q;
  logic               hold_en_q;
  logic [  TimeW-1:0] rd_rel_q;

  assign rd_lat_sum = {1'b0, cfg_q.phy.rddata_en} + (LatW + 1)'(cfg_q.phy.rd_phase);
  assign wr_lat_sum = {1'b0, cfg_q.phy.phy_wrlat} + (LatW + 1)'(cfg_q.phy.wr_phase);
  assign rd_en_lat  = LatCntW'(1) + LatCntW'(rd_lat_sum >> 2);
  assign wr_en_lat  = LatCntW'(1) + LatCntW'(wr_lat_sum >> 2);
  assign rd_ret_lat = rd_en_lat + LatCntW'(cfg_q.phy.phy_rdlat);

  // A line is released once its CAS is older than the alert window, so a line
  // that returns earlier waits hold_q cycles. With the usual window the hold
  // is zero and the line takes the direct path.
  logic [TimeW-1:0] hold_d;

  assign hold_d = (window_q > TimeW'(rd_ret_q) + TimeW'(1)) ?
                  window_q - TimeW'(rd_ret_q) - TimeW'(1) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_pos_q <= '0;
      rd_ret_q    <= '0;
      wr_en_q     <= '0;
      window_q    <= '0;
      hold_q      <= '0;
      hold_en_q   <= 1'b0;
      rd_rel_q    <= '0;
    end else begin
      rd_en_pos_q <= rd_en_lat - 1'b1;
      rd_ret_q    <= rd_ret_lat;
      wr_en_q     <= wr_en_lat;
      window_q    <= TimeW'(cfg_q.feat.alert_window);
      hold_q      <= hold_d;
      hold_en_q   <= hold_q != '0;
      rd_rel_q    <= TimeW'(rd_ret_q) + hold_q;
    end
  end

  // ===========================================================================
  // Read enable schedule
  // ===========================================================================

  // A read CAS enters at slot RdEn-1 and drives the enable from slot 0 in I+RdEn
  logic                 rd_cas;
  logic [MaxCasLat-1:0] en_sched_q;

  assign rd_cas = issue_i.cas.valid && issue_i.cas.kind == CasRd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_sched_q <= '0;
    end else begin
      for (int unsigned k = 0; k < MaxCasLat; k++) begin
        if (rd_cas && rd_en_pos_q == LatCntW'(k)) begin
          en_sched_q[k] <= 1'b1;
        end else if (k + 1 < MaxCasLat) begin
          en_sched_q[k] <= en_sched_q[k+1];
        end else begin
          en_sched_q[k] <= 1'b0;
        end
      end
    end
  end

  assign dfi_rddata_en_o = {DfiPhases{en_sched_q[0]}};

  // ===========================================================================
  // In-flight FIFO
  // ===========================================================================

  // Entries are stamped with their issue cycle I. The arrival pointer walks
  // the entries at their DFI data, the read pointer releases them.
  logic    [        TimeW-1:0] now_q;
  logic                        flight_push;
  logic                        flight_pop;
  flight_t                     flight_new;
  flight_t [InflightDepth-1:0] flight_q;
  logic    [InflightDepth-1:0] lost_q;
  logic    [   FlightPtrW-1:0] flight_wr_ptr_q;
  logic    [   FlightPtrW-1:0] flight_rd_ptr_q;
  logic    [   FlightPtrW-1:0] arrive_ptr_q;
  logic    [   FlightCntW-1:0] flight_count_q;
  logic    [   FlightCntW-1:0] arrive_count_q;
  // Each pointer reads only the fields of its own step
  // verilator lint_off UNUSEDSIGNAL
  flight_t                     head;
  flight_t                     arrive_head;
  // verilator lint_on UNUSEDSIGNAL
  logic                        arrive;
  logic                        depart;

  // A DRAM read issued no more than the window before the mark is lost
  function automatic logic lost_by_mark(logic mark, logic fwd, logic [TimeW-1:0] stamp,
                                        logic [TimeW-1:0] now, logic [TimeW-1:0] window);
    return mark && !fwd && (TimeW'(now - stamp) <= window);
  endfunction

  assign flight_push      = issue_i.cas.valid &&
                            (issue_i.cas.kind == CasRd || issue_i.cas.kind == CasFwd);
  assign flight_new.tag = issue_i.cas.tag;
  assign flight_new.daddr = issue_i.cas.daddr;
  assign flight_new.fwd = issue_i.cas.kind == CasFwd;
  assign flight_new.stamp = now_q;
  assign flight_new.ret = now_q + TimeW'(rd_ret_q);
  assign flight_new.rel = now_q + rd_rel_q;

  assign arrive_head = flight_q[arrive_ptr_q];
  assign arrive = (arrive_count_q != '0) && (arrive_head.ret == now_q);

  assign head = flight_q[flight_rd_ptr_q];
  assign depart = (flight_count_q != '0) && (head.rel == now_q);
  assign flight_pop = depart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q           <= '0;
      flight_q        <= '0;
      lost_q          <= '0;
      flight_wr_ptr_q <= '0;
      flight_rd_ptr_q <= '0;
      arrive_ptr_q    <= '0;
      flight_count_q  <= '0;
      arrive_count_q  <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      for (int unsigned j = 0; j < InflightDepth; j++) begin
        if (lost_by_mark(lost_mark_i, flight_q[j].fwd, flight_q[j].stamp, now_q, window_q)) begin
          lost_q[j] <= 1'b1;
        end
      end
      if (flight_push) begin
        flight_q[flight_wr_ptr_q] <= flight_new;
        lost_q[flight_wr_ptr_q]   <= lost_mark_i && !flight_new.fwd;
        flight_wr_ptr_q           <= flight_ptr_inc(flight_wr_ptr_q);
      end
      if (arrive) begin
        arrive_ptr_q <= flight_ptr_inc(arrive_ptr_q);
      end
      if (flight_pop) begin
        flight_rd_ptr_q <= flight_ptr_inc(flight_rd_ptr_q);
      end
      flight_count_q <= flight_count_q + FlightCntW'(flight_push) - FlightCntW'(flight_pop);
      arrive_count_q <= arrive_count_q + FlightCntW'(flight_push) - FlightCntW'(arrive);
    end
  end

  // ===========================================================================
  // Hold buffer
  // ===========================================================================

  // Raw DRAM lines wait here between arrival and release while the hold is
  // non-zero. At most hold_q + 1 lines are inside, so the flight index
  // modulo HoldDepth never collides.
  logic                hold_we;
  logic                hold_re;
  logic [RawLineW-1:0] hold_rdata;

  assign hold_we = hold_en_q && arrive && !arrive_head.fwd;
  assign hold_re = hold_en_q && depart && !head.fwd;

  opd_ram_1r1w #(
    .Width(RawLineW),
    .Depth(HoldDepth)
  ) u_hold_buf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (hold_we),
    .waddr_i(arrive_ptr_q[HoldPtrW-1:0]),
    .wdata_i({dfi_rddata_dbi_n_i, dfi_rddata_i}),
    .re_i   (hold_re),
    .raddr_i(flight_rd_ptr_q[HoldPtrW-1:0]),
    .rdata_o(hold_rdata)
  );

  // ===========================================================================
  // Forward buffer
  // ===========================================================================

  // Forwarded lines wait here from I+WrEn until their release
  logic                 fwd_re;
  logic [CodeLineW-1:0] fwd_rdata;
  logic [  FwdPtrW-1:0] fwd_wr_ptr_q;
  logic [  FwdPtrW-1:0] fwd_rd_ptr_q;
  logic [  FwdCntW-1:0] fwd_count_q;

  assign fwd_re = depart && head.fwd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_wr_ptr_q <= '0;
      fwd_rd_ptr_q <= '0;
      fwd_count_q  <= '0;
    end else begin
      if (fwd_valid_i) begin
        fwd_wr_ptr_q <= fwd_ptr_inc(fwd_wr_ptr_q);
      end
      if (fwd_re) begin
        fwd_rd_ptr_q <= fwd_ptr_inc(fwd_rd_ptr_q);
      end
      fwd_count_q <= fwd_count_q + FwdCntW'(fwd_valid_i) - FwdCntW'(fwd_re);
    end
  end

  opd_ram_1r1w #(
    .Width(CodeLineW),
    .Depth(FwdDepth)
  ) u_fwd_buf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (fwd_valid_i),
    .waddr_i(fwd_wr_ptr_q),
    .wdata_i(fwd_data_i),
    .re_i   (fwd_re),
    .raddr_i(fwd_rd_ptr_q),
    .rdata_o(fwd_rdata)
  );

  // ===========================================================================
  // DFI input register
  // ===========================================================================

  logic                       in_valid_q;
  logic                       in_fwd_q;
  logic                       in_lost_q;
  logic       [    TimeW-1:0] in_stamp_q;
  opd_rtag_t                  in_tag_q;
  opd_daddr_t                 in_daddr_q;
  logic       [CodeLineW-1:0] in_data_q;
  logic       [ DbiLineW-1:0] in_dbi_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_fwd_q   <= 1'b0;
      in_lost_q  <= 1'b0;
      in_stamp_q <= '0;
      in_tag_q   <= '0;
      in_daddr_q <= '0;
    end else begin
      in_valid_q <= depart;
      in_fwd_q <= head.fwd;
      in_lost_q <= lost_q[flight_rd_ptr_q] || lost_by_mark(
          lost_mark_i, head.fwd, head.stamp, now_q, window_q
      );
      in_stamp_q <= head.stamp;
      in_tag_q <= head.tag;
      in_daddr_q <= head.daddr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|dfi_rddata_valid_i) begin
      in_data_q  <= dfi_rddata_i;
      in_dbi_n_q <= dfi_rddata_dbi_n_i;
    end
  end

  // ===========================================================================
  // DBI decode and ECC correct
  // ===========================================================================

  logic [CodeLineW-1:0]             raw_data;
  logic [ DbiLineW-1:0]             raw_dbi_n;
  logic [CodeLineW-1:0]             dbi_data;
  logic [CodeLineW-1:0]             code_line;
  logic [    LineW-1:0]             corrected;
  logic [ BurstLen-1:0]             word_ce;
  logic [ BurstLen-1:0]             word_ue;
  logic [ BurstLen-1:0][CheckW-1:0] word_syndrome;
  logic [   CheckW-1:0]             first_syndrome;

  assign {raw_dbi_n, raw_data} = hold_en_q ? hold_rdata : {in_dbi_n_q, in_data_q};

  opd_dbi_dec #(
    .Lanes(DbiLineW)
  ) u_dbi_dec (
    .enable_i(cfg_q.feat.rd_dbi),
    .data_i  (raw_data),
    .dbi_n_i (raw_dbi_n),
    .data_o  (dbi_data)
  );

  assign code_line = in_fwd_q ? fwd_rdata : dbi_data;

  for (genvar b = 0; b < BurstLen; b++) begin : g_dec
    opd_ecc_dec u_dec (
      .code_i    (code_line[b*CodeWordW+:CodeWordW]),
      .data_o    (corrected[b*DataWordW+:DataWordW]),
      .ce_o      (word_ce[b]),
      .ue_o      (word_ue[b]),
      .syndrome_o(word_syndrome[b])
    );
  end

  // Syndrome of the lowest failing word
  always_comb begin
    first_syndrome = '0;
    for (int b = BurstLen - 1; b >= 0; b--) begin
      if (word_ce[b] || word_ue[b]) begin
        first_syndrome = word_syndrome[b];
      end
    end
  end

  // ===========================================================================
  // Return register
  // ===========================================================================

  logic                        keep;
  logic                        lost;
  logic                        to_port;
  logic                        ret_valid_q;
  opd_rtag_t                   ret_tag_q;
  opd_daddr_t                  ret_daddr_q;
  logic         [   LineW-1:0] ret_data_q;
  logic         [BurstLen-1:0] ret_ue_q;
  logic         [BurstLen-1:0] ret_ce_q;
  opd_ecc_evt_t                evt_q;
  logic                        scrub_repeat;

  // A lost line is dropped with its ECC event, and its replay returns it
  assign lost = in_lost_q || lost_by_mark(lost_mark_i, in_fwd_q, in_stamp_q, now_q, window_q);
  assign keep = in_valid_q && in_tag_q.dst != DstDrop && !lost;
  assign to_port = in_tag_q.dst == DstPort;

  // The old-data read of a scrub writeback finds the errors that the scrub
  // read has counted, so its correctable words raise no event
  assign scrub_repeat = in_tag_q.writeback;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
      ret_tag_q   <= '0;
      ret_daddr_q <= '0;
      ret_ue_q    <= '0;
      ret_ce_q    <= '0;
      evt_q       <= '0;
    end else begin
      ret_valid_q    <= keep && !to_port;
      ret_tag_q      <= in_tag_q;
      ret_daddr_q    <= in_daddr_q;
      ret_ue_q       <= word_ue;
      ret_ce_q       <= word_ce;
      evt_q.valid    <= keep && ((|word_ue) || ((|word_ce) && !scrub_repeat));
      evt_q.ue       <= |word_ue;
      evt_q.scrub    <= in_tag_q.dst == DstScrub;
      evt_q.daddr    <= in_daddr_q;
      evt_q.syndrome <= first_syndrome;
      evt_q.ce_words <= scrub_repeat ? '0 : WordCountW'($countones(word_ce));
      evt_q.ue_words <= WordCountW'($countones(word_ue));
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q && !to_port) begin
      ret_data_q <= corrected;
    end
  end

  // Tag of the line on rret in the next cycle
  assign rret_next_valid_o = keep;
  assign rret_next_o       = in_tag_q;

  assign rret_o.valid = ret_valid_q;
  assign rret_o.tag   = ret_tag_q;
  assign rret_o.daddr = ret_daddr_q;
  assign rret_o.data  = ret_data_q;
  assign rret_o.ue    = ret_ue_q;
  assign rret_o.ce    = ret_ce_q;
  assign ecc_evt_o    = evt_q;

  // ===========================================================================
  // Port return registers
  // ===========================================================================

  // Every port gets its own copy of the return register, loaded only by its
  // own lines. One shared register drove all four ROBs and set the clock
  // period. The separate enables also keep synthesis from merging the copies.
  logic [NumPorts-1:0]               port_load;
  logic [NumPorts-1:0]               port_valid_q;
  logic [NumPorts-1:0][ RobIdxW-1:0] port_slot_q;
  logic [NumPorts-1:0][BurstLen-1:0] port_ue_q;
  logic [NumPorts-1:0][   LineW-1:0] port_data_q;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_ret
    assign port_load[p] = in_valid_q && to_port && (in_tag_q.port == PortW'(p));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_valid_q[p] <= 1'b0;
        port_slot_q[p]  <= '0;
        port_ue_q[p]    <= '0;
      end else begin
        port_valid_q[p] <= port_load[p] && !lost;
        if (port_load[p]) begin
          port_slot_q[p] <= in_tag_q.slot;
          port_ue_q[p]   <= word_ue;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (port_load[p]) begin
        port_data_q[p] <= corrected;
      end
    end

    // Destination and port are constant, so the port compare in the ROB folds away
    always_comb begin
      port_rret_o[p]          = '0;
      port_rret_o[p].valid    = port_valid_q[p];
      port_rret_o[p].tag.dst  = DstPort;
      port_rret_o[p].tag.port = PortW'(p);
      port_rret_o[p].tag.slot = port_slot_q[p];
      port_rret_o[p].data     = port_data_q[p];
      port_rret_o[p].ue       = port_ue_q[p];
    end
  end

  assign idle_o = (flight_count_q == '0) && !in_valid_q && !ret_valid_q && !(|port_valid_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The PHY latency is fixed, so a burst outside its slot is a broken setup
  a_rddata_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dfi_rddata_valid_i == {DfiPhases{arrive && !arrive_head.fwd}})
  else $fatal(1, "dfi_rddata_valid %b outside the expected return slot", dfi_rddata_valid_i);

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flight_push |->
      wr_en_q >= LatCntW'(MinWrEn) && rd_ret_q >= wr_en_q + LatCntW'(2) &&
      rd_rel_q - TimeW'(wr_en_q) < TimeW'(FwdDepth) && hold_q < TimeW'(HoldDepth))
  else $fatal(1, "latencies out of range, WrEn %0d RdRet %0d hold %0d", wr_en_q, rd_ret_q, hold_q);

  a_flight_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flight_push |-> flight_count_q < FlightCntW'(InflightDepth) || flight_pop)
  else $fatal(1, "in-flight FIFO overflow");

  a_flight_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flight_count_q != '0 |-> TimeW'(head.rel - now_q) <= TimeW'(MaxRdRet) + hold_q)
  else $fatal(1, "in-flight head missed its release");

  a_arrive_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arrive_count_q != '0 |-> TimeW'(arrive_head.ret - now_q) <= TimeW'(MaxRdRet))
  else $fatal(1, "in-flight entry missed its return slot");

  a_arrive_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive_count_q <= flight_count_q);

  // A line goes to one register only
  a_one_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({ret_valid_q, port_valid_q}));

  a_forward_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_q && in_fwd_q |-> !lost);

  logic [MaxCasLat:0] en_busy;
  assign en_busy = {1'b0, en_sched_q};

  a_en_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_cas |-> !en_busy[32'(rd_en_pos_q)+1])
  else $error("read enable slot taken, PHY latency changed while running");

  // At most one line per cycle into the decoder
  a_one_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_re |-> hold_en_q || !(|dfi_rddata_valid_i))
  else $fatal(1, "forward and DRAM line in one return slot");

  a_fwd_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_re |-> fwd_count_q != '0)
  else $fatal(1, "forwarded line missing at its release");

  logic                  fwd_issued;
  logic [FlightCntW-1:0] fwd_owed_q;
  assign fwd_issued = flight_push && flight_new.fwd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_owed_q <= '0;
    end else begin
      fwd_owed_q <= fwd_owed_q + FlightCntW'(fwd_issued) - FlightCntW'(fwd_valid_i);
    end
  end

  a_fwd_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_valid_i |-> fwd_owed_q != '0)
  else $fatal(1, "forwarded line without a forward in flight");

  // Every exempt read follows a scrub read that counted its line
  logic           scrub_counted;
  logic [QIdxW:0] writeback_owed_q;
  assign scrub_counted = keep && (in_tag_q.dst == DstScrub) && (|word_ce) && !(|word_ue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_owed_q <= '0;
    end else begin
      writeback_owed_q <= writeback_owed_q + (QIdxW + 1)'(scrub_counted) -
                          (QIdxW + 1)'(keep && scrub_repeat);
    end
  end

  a_writeback_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_q && in_tag_q.writeback |-> in_tag_q.dst == DstMerge);

  a_writeback_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    keep && scrub_repeat |-> writeback_owed_q != '0)
  else $error("old-data read of a scrub writeback without a counted scrub read");

  a_scrub_counted_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    keep && scrub_repeat |=> !evt_q.valid || (evt_q.ce_words == '0))
  else $error("corrected word of a scrub writeback counted again");

  a_fwd_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_valid_i |-> fwd_count_q < FwdCntW'(FwdDepth))
  else $fatal(1, "forward buffer overflow");
`endif

endmodule
