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

  // Returned lines and ECC events
  output opd_rret_t    rret_o,
  output opd_ecc_evt_t ecc_evt_o
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned MaxCasLat = 1 + ((2 ** LatW + 2) >> 2);
  localparam int unsigned MaxRdRet = MaxCasLat + (2 ** $bits(cfg_i.phy.phy_rdlat)) - 1;
  localparam int unsigned LatCntW = $clog2(MaxRdRet + 1);
  localparam int unsigned TimeW = 8;
  localparam int unsigned FlightPtrW = $clog2(InflightDepth);
  localparam int unsigned FlightCntW = $clog2(InflightDepth + 1);
  localparam int unsigned FwdPtrW = $clog2(FwdDepth);
  localparam int unsigned FwdCntW = $clog2(FwdDepth + 1);
  localparam int unsigned MinWrEn = 3;

  typedef struct packed {
    opd_rtag_t        tag;
    opd_daddr_t       daddr;
    logic             fwd;
    logic [TimeW-1:0] ret;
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

  assign rd_lat_sum = {1'b0, cfg_i.phy.rddata_en} + (LatW + 1)'(cfg_i.phy.rd_phase);
  assign wr_lat_sum = {1'b0, cfg_i.phy.phy_wrlat} + (LatW + 1)'(cfg_i.phy.wr_phase);
  assign rd_en_lat  = LatCntW'(1) + LatCntW'(rd_lat_sum >> 2);
  assign wr_en_lat  = LatCntW'(1) + LatCntW'(wr_lat_sum >> 2);
  assign rd_ret_lat = rd_en_lat + LatCntW'(cfg_i.phy.phy_rdlat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_pos_q <= '0;
      rd_ret_q    <= '0;
      wr_en_q     <= '0;
    end else begin
      rd_en_pos_q <= rd_en_lat - 1'b1;
      rd_ret_q    <= rd_ret_lat;
      wr_en_q     <= wr_en_lat;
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

  // Every entry carries the cycle stamp of its return slot, I+RdRet
  logic    [        TimeW-1:0] now_q;
  logic                        flight_push;
  logic                        flight_pop;
  flight_t                     flight_new;
  flight_t [InflightDepth-1:0] flight_q;
  logic    [   FlightPtrW-1:0] flight_wr_ptr_q;
  logic    [   FlightPtrW-1:0] flight_rd_ptr_q;
  logic    [   FlightCntW-1:0] flight_count_q;
  flight_t                     head;
  logic                        slot;

  assign flight_push      = issue_i.cas.valid &&
                            (issue_i.cas.kind == CasRd || issue_i.cas.kind == CasFwd);
  assign flight_new.tag = issue_i.cas.tag;
  assign flight_new.daddr = issue_i.cas.daddr;
  assign flight_new.fwd = issue_i.cas.kind == CasFwd;
  assign flight_new.ret = now_q + TimeW'(rd_ret_q);

  assign head = flight_q[flight_rd_ptr_q];
  assign slot = (flight_count_q != '0) && (head.ret == now_q);
  assign flight_pop = slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q           <= '0;
      flight_q        <= '0;
      flight_wr_ptr_q <= '0;
      flight_rd_ptr_q <= '0;
      flight_count_q  <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (flight_push) begin
        flight_q[flight_wr_ptr_q] <= flight_new;
        flight_wr_ptr_q           <= flight_ptr_inc(flight_wr_ptr_q);
      end
      if (flight_pop) begin
        flight_rd_ptr_q <= flight_ptr_inc(flight_rd_ptr_q);
      end
      flight_count_q <= flight_count_q + FlightCntW'(flight_push) - FlightCntW'(flight_pop);
    end
  end

  // ===========================================================================
  // Forward buffer
  // ===========================================================================

  // Forwarded lines wait here from I+WrEn until their return slot I+RdRet
  logic                 fwd_re;
  logic [CodeLineW-1:0] fwd_rdata;
  logic [  FwdPtrW-1:0] fwd_wr_ptr_q;
  logic [  FwdPtrW-1:0] fwd_rd_ptr_q;
  logic [  FwdCntW-1:0] fwd_count_q;

  assign fwd_re = slot && head.fwd;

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
  opd_rtag_t                  in_tag_q;
  opd_daddr_t                 in_daddr_q;
  logic       [CodeLineW-1:0] in_data_q;
  logic       [ DbiLineW-1:0] in_dbi_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_fwd_q   <= 1'b0;
      in_tag_q   <= '0;
      in_daddr_q <= '0;
    end else begin
      in_valid_q <= slot;
      in_fwd_q   <= head.fwd;
      in_tag_q   <= head.tag;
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

  logic [CodeLineW-1:0]             dbi_data;
  logic [CodeLineW-1:0]             code_line;
  logic [    LineW-1:0]             corrected;
  logic [ BurstLen-1:0]             word_ce;
  logic [ BurstLen-1:0]             word_ue;
  logic [ BurstLen-1:0][CheckW-1:0] word_syndrome;
  logic [   CheckW-1:0]             first_syndrome;

  opd_dbi_dec #(
    .Lanes(DbiLineW)
  ) u_dbi_dec (
    .enable_i(cfg_i.feat.rd_dbi),
    .data_i  (in_data_q),
    .dbi_n_i (in_dbi_n_q),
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
  logic                        ret_valid_q;
  opd_rtag_t                   ret_tag_q;
  opd_daddr_t                  ret_daddr_q;
  logic         [   LineW-1:0] ret_data_q;
  logic         [BurstLen-1:0] ret_ue_q;
  logic         [BurstLen-1:0] ret_ce_q;
  opd_ecc_evt_t                evt_q;

  assign keep = in_valid_q && in_tag_q.dst != DstDrop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
      ret_tag_q   <= '0;
      ret_daddr_q <= '0;
      ret_ue_q    <= '0;
      ret_ce_q    <= '0;
      evt_q       <= '0;
    end else begin
      ret_valid_q    <= keep;
      ret_tag_q      <= in_tag_q;
      ret_daddr_q    <= in_daddr_q;
      ret_ue_q       <= word_ue;
      ret_ce_q       <= word_ce;
      evt_q.valid    <= keep && (|(word_ce | word_ue));
      evt_q.ue       <= |word_ue;
      evt_q.scrub    <= in_tag_q.dst == DstScrub;
      evt_q.daddr    <= in_daddr_q;
      evt_q.syndrome <= first_syndrome;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      ret_data_q <= corrected;
    end
  end

  assign rret_o.valid = ret_valid_q;
  assign rret_o.tag   = ret_tag_q;
  assign rret_o.daddr = ret_daddr_q;
  assign rret_o.data  = ret_data_q;
  assign rret_o.ue    = ret_ue_q;
  assign rret_o.ce    = ret_ce_q;
  assign ecc_evt_o    = evt_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The PHY latency is fixed, so a burst outside its slot is a broken setup
  a_rddata_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dfi_rddata_valid_i == {DfiPhases{slot && !head.fwd}})
  else $fatal(1, "dfi_rddata_valid %b outside the expected return slot", dfi_rddata_valid_i);

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flight_push |->
      wr_en_q >= LatCntW'(MinWrEn) && rd_ret_q >= wr_en_q + LatCntW'(2) &&
      rd_ret_q - wr_en_q < LatCntW'(FwdDepth))
  else $fatal(1, "PHY latencies out of range, WrEn %0d RdRet %0d", wr_en_q, rd_ret_q);

  a_flight_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flight_push |-> flight_count_q < FlightCntW'(InflightDepth) || flight_pop)
  else $fatal(1, "in-flight FIFO overflow");

  a_flight_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flight_count_q != '0 |-> TimeW'(head.ret - now_q) <= TimeW'(MaxRdRet))
  else $fatal(1, "in-flight head missed its return slot");

  logic [MaxCasLat:0] en_busy;
  assign en_busy = {1'b0, en_sched_q};

  a_en_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_cas |-> !en_busy[32'(rd_en_pos_q)+1])
  else $error("read enable slot taken, PHY latency changed while running");

  // At most one line per cycle into the decoder
  a_one_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_re |-> !(|dfi_rddata_valid_i))
  else $fatal(1, "forward and DRAM line in one return slot");

  a_fwd_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_re |-> fwd_count_q != '0)
  else $fatal(1, "forwarded line missing at its return slot");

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

  a_fwd_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_valid_i |-> fwd_count_q < FwdCntW'(FwdDepth))
  else $fatal(1, "forward buffer overflow");
`endif

endmodule
