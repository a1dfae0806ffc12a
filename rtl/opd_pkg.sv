// =============================================================================
// opd_pkg.sv : shared types and configuration of the controller
// =============================================================================

package opd_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // AXI ports
  localparam int unsigned NumPorts   = 4;
  localparam int unsigned PortW      = 2;
  localparam int unsigned AxiAddrW   = 36;
  localparam int unsigned AxiDataW   = 256;
  localparam int unsigned AxiStrbW   = AxiDataW / 8;
  localparam int unsigned AxiIdW     = 8;
  localparam int unsigned AxiLenW    = 8;
  localparam int unsigned AxiQosW    = 4;
  localparam int unsigned AxiUserW   = 1;

  // APB port
  localparam int unsigned ApbAddrW   = 12;
  localparam int unsigned ApbDataW   = 32;

  // Lines and code words
  localparam int unsigned LineBytes  = 64;
  localparam int unsigned LineOffW   = 6;
  localparam int unsigned LineW      = LineBytes * 8;
  localparam int unsigned LineStrbW  = LineBytes;
  localparam int unsigned LineAddrW  = AxiAddrW - LineOffW;
  localparam int unsigned BeatsPerLine = LineW / AxiDataW;
  localparam int unsigned DataWordW  = 64;
  localparam int unsigned CheckW     = 8;
  localparam int unsigned CodeWordW  = DataWordW + CheckW;
  localparam int unsigned BurstLen   = 8;
  localparam int unsigned WordCountW = $clog2(BurstLen + 1);
  localparam int unsigned CodeLineW  = CodeWordW * BurstLen;
  localparam int unsigned LanesPerBeat = CodeWordW / 8;
  localparam int unsigned DbiLineW   = LanesPerBeat * BurstLen;

  // DRAM geometry
  localparam int unsigned MaxRanks   = 2;
  localparam int unsigned RankW      = 1;
  localparam int unsigned NumBg      = 4;
  localparam int unsigned BgW        = 2;
  localparam int unsigned BanksPerBg = 4;
  localparam int unsigned BaW        = 2;
  localparam int unsigned BanksPerRank = NumBg * BanksPerBg;
  localparam int unsigned NumBanks   = MaxRanks * BanksPerRank;
  localparam int unsigned BankW      = RankW + BgW + BaW;
  localparam int unsigned RowW       = 17;
  localparam int unsigned ColW       = 10;
  localparam int unsigned ColLineW   = ColW - 3;
  localparam int unsigned MinRowBits = 15;

  // DFI at 1:4
  localparam int unsigned DfiPhases  = 4;
  localparam int unsigned DfiAddrW   = 18;
  localparam int unsigned DfiDataW   = 2 * CodeWordW;
  localparam int unsigned DfiDbiW    = 2 * LanesPerBeat;

  // Queues and buffers
  localparam int unsigned RdqDepth   = 64;
  localparam int unsigned WrqDepth   = 64;
  localparam int unsigned QIdxW      = 6;
  localparam int unsigned UrgentRsv  = 8;
  localparam int unsigned RobDepth   = 32;
  localparam int unsigned RobIdxW    = 5;
  localparam int unsigned RobUrgentRsv = 12;
  localparam int unsigned PortIds    = 8;
  localparam int unsigned PortIdW    = 3;
  localparam int unsigned PortBursts = 32;
  localparam int unsigned BurstIdxW  = 5;
  localparam int unsigned UrgentBurstRsv = 4;
  localparam int unsigned UrgentIdRsv = 1;
  localparam int unsigned LongStart  = 16;
  localparam int unsigned PortWdbLines = 4;
  localparam int unsigned InflightDepth = 32;
  localparam int unsigned HistDepth  = 64;
  localparam int unsigned AlertWindowMin = 2;
  localparam int unsigned AlertWindowMax = 18;
  localparam int unsigned MergeDepth = 4;
  localparam int unsigned NumMntSrc  = 2;

  // Register field widths
  localparam int unsigned TimW       = 8;
  localparam int unsigned TimLongW   = 11;
  localparam int unsigned RefiW      = 16;
  localparam int unsigned LatW       = 6;
  localparam int unsigned AgeW       = 16;
  localparam int unsigned IntervalW  = 24;
  localparam int unsigned MrW        = 18;

  // Controller cycles of pulled-in refresh credit
  localparam int unsigned ReachW     = RefiW + 2;

  // ===========================================================================
  // AXI4 and APB4 structs
  // ===========================================================================

  typedef enum logic [1:0] {
    AxiBurstFixed = 2'b00,
    AxiBurstIncr  = 2'b01,
    AxiBurstWrap  = 2'b10
  } opd_axi_burst_e;

  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespExOkay = 2'b01,
    AxiRespSlvErr = 2'b10,
    AxiRespDecErr = 2'b11
  } opd_axi_resp_e;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [AxiLenW-1:0]  len;
    logic [2:0]          size;
    opd_axi_burst_e      burst;
    logic                lock;
    logic [3:0]          cache;
    logic [2:0]          prot;
    logic [AxiQosW-1:0]  qos;
    logic [3:0]          region;
  } opd_axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } opd_axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    opd_axi_resp_e     resp;
  } opd_axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    opd_axi_resp_e       resp;
    logic                last;
    logic [AxiUserW-1:0] user;
  } opd_axi_r_t;

  typedef struct packed {
    opd_axi_ax_t aw;
    logic        aw_valid;
    opd_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    opd_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } opd_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    opd_axi_b_t b;
    logic       b_valid;
    logic       ar_ready;
    opd_axi_r_t r;
    logic       r_valid;
  } opd_axi_rsp_t;

  typedef struct packed {
    logic [ApbAddrW-1:0]   paddr;
    logic [2:0]            pprot;
    logic                  psel;
    logic                  penable;
    logic                  pwrite;
    logic [ApbDataW-1:0]   pwdata;
    logic [ApbDataW/8-1:0] pstrb;
  } opd_apb_req_t;

  typedef struct packed {
    logic                pready;
    logic [ApbDataW-1:0] prdata;
    logic                pslverr;
  } opd_apb_rsp_t;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef enum logic [1:0] {
    PageOpen   = 2'd0,
    PageClosed = 2'd1,
    PageTimer  = 2'd2
  } opd_page_e;

  typedef enum logic [1:0] {
    Ref1x = 2'd0,
    Ref2x = 2'd1,
    Ref4x = 2'd2
  } opd_ref_mode_e;

  // DRAM timing, every field in nCK
  typedef struct packed {
    logic [TimW-1:0]     rcd;
    logic [TimW-1:0]     rp;
    logic [TimW-1:0]     ras;
    logic [TimW-1:0]     rc;
    logic [TimW-1:0]     rtp;
    logic [TimW-1:0]     wr;
    logic [TimW-1:0]     rrd_s;
    logic [TimW-1:0]     rrd_l;
    logic [TimW-1:0]     faw;
    logic [TimW-1:0]     ccd_s;
    logic [TimW-1:0]     ccd_l;
    logic [TimW-1:0]     wtr_s;
    logic [TimW-1:0]     wtr_l;
    logic [TimW-1:0]     mrd;
    logic [TimW-1:0]     mod;
    logic [TimW-1:0]     cke;
    logic [TimW-1:0]     xp;
    logic [TimW-1:0]     zqcs;
    logic [TimW-1:0]     cksre;
    logic [TimW-1:0]     cksrx;
    logic [TimW-1:0]     ckesr;
    logic [TimLongW-1:0] rfc1;
    logic [TimLongW-1:0] rfc2;
    logic [TimLongW-1:0] rfc4;
    logic [TimLongW-1:0] xs;
    logic [TimLongW-1:0] xsdll;
    logic [TimLongW-1:0] zqinit;
    logic [TimLongW-1:0] zqoper;
    logic [TimLongW-1:0] xpr;
    logic [RefiW-1:0]    refi;
  } opd_tim_t;

  // CAS latencies and turnarounds, nCK
  typedef struct packed {
    logic [LatW-1:0] cl;
    logic [LatW-1:0] cwl;
    logic [LatW-1:0] al;
    logic [3:0]      pl;
    logic [3:0]      rd_dbi_add;
    logic [TimW-1:0] rtw;
    logic [TimW-1:0] rtr_rank;
    logic [TimW-1:0] wtw_rank;
    logic [TimW-1:0] wtr_rank;
  } opd_lat_t;

  // PHY latencies and command phases
  typedef struct packed {
    logic [LatW-1:0] phy_wrlat;
    logic [LatW-1:0] rddata_en;
    logic [3:0]      phy_rdlat;
    logic [1:0]      rd_phase;
    logic [1:0]      wr_phase;
    logic [1:0]      act_phase;
    logic [1:0]      pre_phase;
  } opd_phy_t;

  typedef struct packed {
    logic       two_ranks;
    logic [1:0] row_sel;
    logic       bank_hash;
  } opd_map_t;

  typedef struct packed {
    opd_page_e [MaxRanks-1:0] policy;
    logic [15:0]              timer;
  } opd_page_t;

  typedef struct packed {
    logic [6:0] wr_hi_wm;
    logic [6:0] wr_lo_wm;
    logic [6:0] drain_min;
    logic [6:0] drain_max;
    logic [7:0] rank_run;
  } opd_sched_t;

  typedef struct packed {
    logic [NumPorts-1:0] interleave_off;
    logic [PortW-1:0]   urgent_port;
    logic               urgent_port_en;
    logic [AxiQosW-1:0] qos_thresh;
    logic               qos_en;
  } opd_qos_t;

  typedef struct packed {
    logic       enable;
    logic [7:0] rate;
    logic [7:0] burst;
  } opd_regul_t;

  typedef struct packed {
    logic [AgeW-1:0] urgent;
    logic [AgeW-1:0] read;
    logic [AgeW-1:0] write;
    logic [AgeW-1:0] scrub;
  } opd_age_t;

  typedef struct packed {
    logic          enable;
    opd_ref_mode_e mode;
    logic          pull_in;
  } opd_ref_t;

  typedef struct packed {
    logic                 zq_en;
    logic [IntervalW-1:0] zq_interval;
    logic                 pd_en;
    logic                 sr_en;
    logic [15:0]          pd_idle;
    logic [15:0]          sr_idle;
    logic                 ctrlupd_en;
    logic [IntervalW-1:0] ctrlupd_interval;
  } opd_pwr_t;

  typedef struct packed {
    logic                 enable;
    logic [IntervalW-1:0] interval;
    logic [LineAddrW-1:0] start;
    logic [LineAddrW-1:0] stop;
  } opd_scrub_cfg_t;

  typedef struct packed {
    logic       wr_dbi;
    logic       rd_dbi;
    logic       parity;
    logic [7:0] alert_window;
    logic [3:0] alert_retry;
  } opd_feat_t;

  typedef struct packed {
    logic [MaxRanks-1:0][MaxRanks-1:0] wr;
    logic [MaxRanks-1:0][MaxRanks-1:0] rd;
  } opd_odt_t;

  // Power-up waits, in units of 16 controller cycles
  typedef struct packed {
    logic [15:0] reset_low;
    logic [15:0] cke_wait;
  } opd_init_cfg_t;

  // Index k holds MRk, programmed at initialization
  typedef logic [6:0][MrW-1:0] opd_mr_t;

  typedef struct packed {
    opd_tim_t                  tim;
    opd_lat_t                  lat;
    opd_phy_t                  phy;
    opd_map_t                  map;
    opd_page_t                 page;
    opd_sched_t                sched;
    opd_qos_t                  qos;
    opd_regul_t [NumPorts-1:0] regul;
    opd_age_t                  age;
    opd_ref_t                  refresh;
    opd_pwr_t                  pwr;
    opd_scrub_cfg_t            scrub;
    opd_feat_t                 feat;
    opd_odt_t                  odt;
    opd_init_cfg_t             init;
    opd_mr_t                   mr;
  } opd_cfg_t;

  // ===========================================================================
  // Line requests between port, arbiter and queues
  // ===========================================================================

  typedef struct packed {
    logic [LineAddrW-1:0] addr;
    logic                 urgent;
    logic [RobIdxW-1:0]   slot;
    logic [PortIdW-1:0]   tid;
    logic [AgeW-1:0]      age;
  } opd_rd_line_t;

  // Class lent to the queued reads of one ID entry of a port
  typedef struct packed {
    logic               valid;
    logic [PortIdW-1:0] tid;
  } opd_rd_lend_t;

  typedef struct packed {
    logic [LineAddrW-1:0] addr;
    logic [AxiQosW-1:0]   qos;
    logic [LineW-1:0]     data;
    logic [LineStrbW-1:0] strb;
  } opd_wr_line_t;

  typedef struct packed {
    logic [RankW-1:0]    rank;
    logic [BgW-1:0]      bg;
    logic [BaW-1:0]      ba;
    logic [RowW-1:0]     row;
    logic [ColLineW-1:0] col;
  } opd_daddr_t;

  typedef enum logic [1:0] {
    ClsNormal = 2'd0,
    ClsUrgent = 2'd1,
    ClsScrub  = 2'd2
  } opd_cls_e;

  typedef struct packed {
    opd_daddr_t         daddr;
    opd_cls_e           cls;
    logic [PortW-1:0]   port;
    logic [RobIdxW-1:0] slot;
    logic [PortIdW-1:0] tid;
    logic [AgeW-1:0]    age;
  } opd_rq_ins_t;

  typedef struct packed {
    opd_daddr_t       daddr;
    opd_cls_e         cls;
    logic             partial;
    logic [PortW-1:0] port;
  } opd_wq_ins_t;

  typedef struct packed {
    logic [QIdxW-1:0]     idx;
    logic [LineW-1:0]     data;
    logic [LineStrbW-1:0] strb;
  } opd_wdb_ins_t;

  // ===========================================================================
  // Issue bundle
  // ===========================================================================

  typedef enum logic [1:0] {
    DstPort  = 2'd0,
    DstMerge = 2'd1,
    DstScrub = 2'd2,
    DstDrop  = 2'd3
  } opd_dst_e;

  // Destination of a returned line. writeback marks the old-data read of a
  // scrub writeback, whose corrected words the scrub read has counted.
  typedef struct packed {
    opd_dst_e           dst;
    logic               writeback;
    logic [PortW-1:0]   port;
    logic [RobIdxW-1:0] slot;
    logic [QIdxW-1:0]   widx;
  } opd_rtag_t;

  typedef enum logic [1:0] {
    CasRd  = 2'd0,
    CasWr  = 2'd1,
    CasFwd = 2'd2
  } opd_cas_e;

  // widx is the WDB word for CasWr and the merge target of an RMW read. A
  // CasFwd reads WDB word source and returns with tag, so a forward with
  // tag.dst == DstMerge merges a queued write into a partial one.
  typedef struct packed {
    logic             valid;
    opd_cas_e         kind;
    logic             ap;
    opd_daddr_t       daddr;
    opd_rtag_t        tag;
    logic [QIdxW-1:0] source;
  } opd_cas_t;

  typedef struct packed {
    logic       valid;
    opd_daddr_t daddr;
  } opd_act_t;

  typedef enum logic [3:0] {
    McNone = 4'd0,
    McPre  = 4'd1,
    McPrea = 4'd2,
    McRef  = 4'd3,
    McMrs  = 4'd4,
    McZqcs = 4'd5,
    McZqcl = 4'd6,
    McPde  = 4'd7,
    McPdx  = 4'd8,
    McSre  = 4'd9,
    McSrx  = 4'd10
  } opd_mc_e;

  // PRE and maintenance slot; addr carries the MRS opcode
  typedef struct packed {
    opd_mc_e               cmd;
    logic [RankW-1:0]      rank;
    logic [BgW-1:0]        bg;
    logic [BaW-1:0]        ba;
    logic [DfiAddrW-1:0]   addr;
  } opd_mcmd_t;

  typedef struct packed {
    opd_cas_t  cas;
    opd_act_t  act;
    opd_mcmd_t mc;
  } opd_bundle_t;

  // One-hot form of a bundle for the timing checker, indexed by bank_index
  // or by rank. A forward sets no bit.
  typedef struct packed {
    logic [NumBanks-1:0] act;
    logic [NumBanks-1:0] rd;
    logic [NumBanks-1:0] wr;
    logic [NumBanks-1:0] pre;
    logic [MaxRanks-1:0] act_rank;
    logic [MaxRanks-1:0] rd_rank;
    logic [MaxRanks-1:0] wr_rank;
    logic [MaxRanks-1:0] prea;
    logic [MaxRanks-1:0] refresh;
    logic [MaxRanks-1:0] mrs;
    logic [MaxRanks-1:0] zqcs;
    logic [MaxRanks-1:0] zqcl;
    logic [MaxRanks-1:0] pde;
    logic [MaxRanks-1:0] pdx;
    logic [MaxRanks-1:0] sre;
    logic [MaxRanks-1:0] srx;
  } opd_pick_hot_t;

  // ===========================================================================
  // Bank readiness and open rows
  // ===========================================================================

  // Bank index is {rank, bg, ba}
  typedef struct packed {
    logic [NumBanks-1:0] act;
    logic [NumBanks-1:0] rd;
    logic [NumBanks-1:0] wr;
    logic [NumBanks-1:0] pre;
    logic [MaxRanks-1:0] prea;
    logic [MaxRanks-1:0] refresh;
    logic [MaxRanks-1:0] mrs;
    logic [MaxRanks-1:0] zq;
    logic [MaxRanks-1:0] pde;
    logic [MaxRanks-1:0] pdx;
    logic [MaxRanks-1:0] sre;
    logic [MaxRanks-1:0] srx;
  } opd_ready_t;

  typedef struct packed {
    logic [NumBanks-1:0]           open;
    logic [NumBanks-1:0][RowW-1:0] row;
  } opd_rows_t;

  // ===========================================================================
  // Data paths
  // ===========================================================================

  typedef struct packed {
    logic                 valid;
    opd_rtag_t            tag;
    opd_daddr_t           daddr;
    logic [LineW-1:0]     data;
    logic [BurstLen-1:0]  ue;
    logic [BurstLen-1:0]  ce;
  } opd_rret_t;

  typedef struct packed {
    logic             valid;
    logic [QIdxW-1:0] idx;
  } opd_widx_t;

  typedef struct packed {
    logic                  valid;
    logic                  ue;
    logic                  scrub;
    opd_daddr_t            daddr;
    logic [7:0]            syndrome;
    logic [WordCountW-1:0] ce_words;
    logic [WordCountW-1:0] ue_words;
  } opd_ecc_evt_t;

  // ===========================================================================
  // Queue and scheduler internal types
  // ===========================================================================

  // Candidate groups of the first pick stage, one per rank and bank group
  localparam int unsigned NumGroups  = MaxRanks * NumBg;
  localparam int unsigned GroupW     = RankW + BgW;
  localparam int unsigned AgeKeyW    = 10;
  localparam int unsigned PinW       = QIdxW + 1;
  localparam int unsigned DrainW     = 7;
  localparam int unsigned DataWaitW  = 7;

  // Scheduling priority, aged above urgent
  typedef enum logic [1:0] {
    PrioNormal     = 2'd0,
    PrioUrgent     = 2'd1,
    PrioAged       = 2'd2,
    PrioAgedUrgent = 2'd3
  } opd_prio_e;

  // Threshold that ages an entry
  typedef enum logic [1:0] {
    AgeClsUrgent = 2'd0,
    AgeClsRead   = 2'd1,
    AgeClsWrite  = 2'd2,
    AgeClsScrub  = 2'd3
  } opd_age_cls_e;

  // Queue operation of the CAS slot in the current pick
  typedef enum logic [2:0] {
    QopNone  = 3'd0,
    QopRead  = 3'd1,
    QopFwd   = 3'd2,
    QopRmw   = 3'd3,
    QopWrite = 3'd4
  } opd_qop_e;

  // First-stage candidate. idx is the entry in its own queue, widx the
  // write entry a forward reads. fresh marks a read written in the previous
  // cycle whose CAM result arrives with the candidate.
  typedef struct packed {
    logic               valid;
    logic               fresh;
    logic               rmw;
    logic               scrub;
    opd_prio_e          prio;
    logic [AgeKeyW-1:0] age;
    logic [QIdxW-1:0]   idx;
    logic [QIdxW-1:0]   widx;
    logic [PortW-1:0]   port;
    logic [RobIdxW-1:0] slot;
    opd_daddr_t         daddr;
  } opd_qcand_t;

  typedef opd_qcand_t [MaxRanks-1:0][NumBg-1:0] opd_qcand_grp_t;

  typedef struct packed {
    // Registered candidates
    opd_qcand_grp_t            rd_cas;
    opd_qcand_grp_t            rd_miss;
    opd_qcand_grp_t            rmw_cas;
    opd_qcand_grp_t            wr_cas;
    opd_qcand_grp_t            wq_miss;
    opd_qcand_t                fwd;
    // CAM hazard of the fresh read, combinational
    logic                      cancel;
    // Queue summary
    logic                      rd_any;
    opd_prio_e                 rd_prio;
    logic                      wr_any;
    opd_prio_e                 wr_prio;
    logic [QIdxW:0]            wr_pending;
    logic [NumBanks-1:0]       urgent_bank;
    logic [MaxRanks-1:0]       urgent_act;
    logic [MaxRanks-1:0]       urgent_rd;
    logic [NumBanks-1:0]       hit_rd;
    logic [NumBanks-1:0]       hit_wr;
    // Highest class of the eligible hits per bank, Normal without a hit
    opd_prio_e [NumBanks-1:0]  hit_rd_prio;
    opd_prio_e [NumBanks-1:0]  hit_wr_prio;
    // Banks with a miss candidate and the highest class of those misses
    logic [NumBanks-1:0]       miss_rd_bank;
    logic [NumBanks-1:0]       miss_wr_bank;
    opd_prio_e [NumBanks-1:0]  miss_rd_prio;
    opd_prio_e [NumBanks-1:0]  miss_wr_prio;
    logic [NumBanks-1:0]       hit_shared;
    logic [NumBanks-1:0]       hit_any;
  } opd_sched_cand_t;

  // The one-hot fields repeat the pick for the per-entry and per-bank
  // updates of the queues. wr_hot is the write CAS, rmw_hot the RMW entry,
  // src_hot the write whose WDB word an RMW merge reads, rd_hot the bank of
  // a read CAS, replays included.
  typedef struct packed {
    opd_qop_e            op;
    logic [QIdxW-1:0]    rq_idx;
    logic [QIdxW-1:0]    wq_idx;
    logic [WrqDepth-1:0] wr_hot;
    logic [WrqDepth-1:0] rmw_hot;
    logic [WrqDepth-1:0] src_hot;
    logic [NumBanks-1:0] rd_hot;
    logic                write_mode;
  } opd_sched_ctl_t;

  // Same 64-byte line
  function automatic logic same_line(opd_daddr_t a, opd_daddr_t b);
    return a == b;
  endfunction

  // Row-hit bit of a queued entry after the commands of one pick. The CAS tag
  // and the maintenance opcode are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic row_hit_next(opd_daddr_t entry, logic hit, opd_bundle_t pick);
    logic [BankW-1:0] bank;
    logic             next;
    bank = bank_index(entry);
    next = hit;
    if (pick.cas.valid && pick.cas.ap && (pick.cas.kind != CasFwd) &&
        (bank_index(pick.cas.daddr) == bank)) begin
      next = 1'b0;
    end
    if ((pick.mc.cmd == McPre) && ({pick.mc.rank, pick.mc.bg, pick.mc.ba} == bank)) begin
      next = 1'b0;
    end
    if ((pick.mc.cmd == McPrea) && (pick.mc.rank == entry.rank)) begin
      next = 1'b0;
    end
    if (pick.act.valid && (bank_index(pick.act.daddr) == bank)) begin
      next = (pick.act.daddr.row == entry.row);
    end
    return next;
  endfunction

  // ACT or PRE to the bank of an entry in one pick
  function automatic logic bank_touched(opd_daddr_t entry, opd_bundle_t pick);
    logic [BankW-1:0] bank;
    bank = bank_index(entry);
    return (pick.act.valid && (bank_index(pick.act.daddr) == bank)) ||
           ((pick.mc.cmd == McPre) && ({pick.mc.rank, pick.mc.bg, pick.mc.ba} == bank)) ||
           ((pick.mc.cmd == McPrea) && (pick.mc.rank == entry.rank));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Two or more bits set and any bit set, as {two, any} from one balanced tree
  function automatic logic [1:0] any_and_two(logic [RdqDepth-1:0] vec);
    logic [RdqDepth-1:0] any;
    logic [RdqDepth-1:0] two;
    any = vec;
    two = '0;
    for (int width = RdqDepth / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        two[k] = two[2*k] || two[2*k+1] || (any[2*k] && any[2*k+1]);
        any[k] = any[2*k] || any[2*k+1];
      end
    end
    return {two[0], any[0]};
  endfunction

  // Entries of a group share its rank and bank group, so the group number
  // stands in for those fields instead of a select across the queue
  function automatic opd_qcand_t with_group(opd_qcand_t cand, logic [GroupW-1:0] number);
    opd_qcand_t result;
    result = cand;
    if (cand.valid) begin
      {result.daddr.rank, result.daddr.bg} = number;
    end
    return result;
  endfunction

  // Lowest clear bit, as eight groups of eight to keep the encoder shallow
  function automatic logic [QIdxW-1:0] first_free(logic [RdqDepth-1:0] used);
    logic [7:0]      group_free;
    logic [7:0][2:0] low;
    logic [2:0]      group;
    group_free = '0;
    low        = '0;
    group      = '0;
    for (int g = 0; g < 8; g++) begin
      group_free[g] = ~&used[g*8+:8];
      for (int k = 7; k >= 0; k--) begin
        if (!used[g*8+k]) begin
          low[g] = 3'(k);
        end
      end
    end
    for (int g = 7; g >= 0; g--) begin
      if (group_free[g]) begin
        group = 3'(g);
      end
    end
    return {group, low[group]};
  endfunction

  // Index of a one-hot vector
  function automatic logic [QIdxW-1:0] onehot_index(logic [RdqDepth-1:0] vec);
    logic [QIdxW-1:0]    idx;
    logic [RdqDepth-1:0] mask;
    for (int b = 0; b < QIdxW; b++) begin
      for (int k = 0; k < RdqDepth; k++) begin
        mask[k] = k[b];
      end
      idx[b] = |(vec & mask);
    end
    return idx;
  endfunction

  // Highest priority present in a set of entries
  function automatic opd_prio_e max_prio(logic [RdqDepth-1:0] elig, logic [RdqDepth-1:0] aged,
                                         logic [RdqDepth-1:0] urgent);
    if (|(elig & aged & urgent)) begin
      return PrioAgedUrgent;
    end else if (|(elig & aged)) begin
      return PrioAged;
    end else if (|(elig & urgent)) begin
      return PrioUrgent;
    end
    return PrioNormal;
  endfunction

  // Highest priority of a set from the OR of its aged, urgent and aged urgent flags
  function automatic opd_prio_e flag_prio(logic aged, logic urgent, logic aged_urgent);
    return opd_prio_e'({aged, aged ? aged_urgent : urgent});
  endfunction

  // ===========================================================================
  // Functions
  // ===========================================================================

  // Row and column do not select the bank
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BankW-1:0] bank_index(opd_daddr_t daddr);
    return {daddr.rank, daddr.bg, daddr.ba};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // One-hot form of the PRE or maintenance slot
  // verilator lint_off UNUSEDSIGNAL
  function automatic opd_pick_hot_t mcmd_hot(opd_mcmd_t mc);
    opd_pick_hot_t hot;
    hot = '0;
    unique case (mc.cmd)
      McPre:   hot.pre[{mc.rank, mc.bg, mc.ba}] = 1'b1;
      McPrea:  hot.prea[mc.rank] = 1'b1;
      McRef:   hot.refresh[mc.rank] = 1'b1;
      McMrs:   hot.mrs[mc.rank] = 1'b1;
      McZqcs:  hot.zqcs[mc.rank] = 1'b1;
      McZqcl:  hot.zqcl[mc.rank] = 1'b1;
      McPde:   hot.pde[mc.rank] = 1'b1;
      McPdx:   hot.pdx[mc.rank] = 1'b1;
      McSre:   hot.sre[mc.rank] = 1'b1;
      McSrx:   hot.srx[mc.rank] = 1'b1;
      default: ;
    endcase
    return hot;
  endfunction

  // One-hot form of a whole bundle
  function automatic opd_pick_hot_t bundle_hot(opd_bundle_t pick);
    opd_pick_hot_t hot;
    hot = mcmd_hot(pick.mc);
    if (pick.act.valid) begin
      hot.act[bank_index(pick.act.daddr)] = 1'b1;
      hot.act_rank[pick.act.daddr.rank]   = 1'b1;
    end
    if (pick.cas.valid && (pick.cas.kind == CasRd)) begin
      hot.rd[bank_index(pick.cas.daddr)] = 1'b1;
      hot.rd_rank[pick.cas.daddr.rank]   = 1'b1;
    end
    if (pick.cas.valid && (pick.cas.kind == CasWr)) begin
      hot.wr[bank_index(pick.cas.daddr)] = 1'b1;
      hot.wr_rank[pick.cas.daddr.rank]   = 1'b1;
    end
    return hot;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
