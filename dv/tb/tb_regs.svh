// =============================================================================
// tb_regs.svh : register offsets and the register image of a configuration
// =============================================================================

// =============================================================================
// Offsets
// =============================================================================

localparam bit [11:0] RegId = 12'h000;
localparam bit [11:0] RegCtrl = 12'h004;
localparam bit [11:0] RegStatus = 12'h008;
localparam bit [11:0] RegTim0 = 12'h010;
localparam bit [11:0] RegLat = 12'h038;
localparam bit [11:0] RegTurn = 12'h03C;
localparam bit [11:0] RegPhy = 12'h040;
localparam bit [11:0] RegPhase = 12'h044;
localparam bit [11:0] RegMap = 12'h048;
localparam bit [11:0] RegPage = 12'h04C;
localparam bit [11:0] RegSched = 12'h050;
localparam bit [11:0] RegSched2 = 12'h054;
localparam bit [11:0] RegQos = 12'h058;
localparam bit [11:0] RegAge0 = 12'h05C;
localparam bit [11:0] RegAge1 = 12'h060;
localparam bit [11:0] RegRegul0 = 12'h064;
localparam bit [11:0] RegRef = 12'h074;
localparam bit [11:0] RegZq = 12'h078;
localparam bit [11:0] RegPwr = 12'h07C;
localparam bit [11:0] RegPwr2 = 12'h080;
localparam bit [11:0] RegCtrlupd = 12'h084;
localparam bit [11:0] RegScrub = 12'h088;
localparam bit [11:0] RegFeat = 12'h094;
localparam bit [11:0] RegAlert = 12'h098;
localparam bit [11:0] RegOdt = 12'h09C;
localparam bit [11:0] RegMr0 = 12'h0A0;
localparam bit [11:0] RegMrsCmd = 12'h0C0;
localparam bit [11:0] RegEccCeCnt = 12'h0D0;
localparam bit [11:0] RegEccUeCnt = 12'h0D4;
localparam bit [11:0] RegEccLogAddr = 12'h0D8;
localparam bit [11:0] RegEccLogInfo = 12'h0DC;
localparam bit [11:0] RegAlertCnt = 12'h0E0;
localparam bit [11:0] RegInitWait = 12'h0E8;
localparam bit [11:0] RegIntStatus = 12'h0F0;
localparam bit [11:0] RegIntEnable = 12'h0F4;
localparam bit [11:0] RegEvt0 = 12'h100;

localparam bit [31:0] IdValue = 32'h4F50_0100;

typedef enum int {
  EvtRdCas   = 0,
  EvtWrCas   = 1,
  EvtAct     = 2,
  EvtPre     = 3,
  EvtRef     = 4,
  EvtForward = 5,
  EvtRmwRead = 6,
  EvtUrgent  = 7
} tb_evt_e;

// =============================================================================
// Controller settings beside the DRAM timing
// =============================================================================

typedef struct {
  int page_policy0;
  int page_policy1;
  int page_timer;
  int wr_hi_wm;
  int wr_lo_wm;
  int drain_min;
  int drain_max;
  int rank_run;
  int urgent_port;
  int urgent_port_en;
  int qos_thresh;
  int qos_en;
  int interleave_off;
  int age_urgent;
  int age_read;
  int age_write;
  int age_scrub;
  int bank_hash;
  int reserved_row_sel;
  int refresh_en;
  int pull_in;
  int reset_low;
  int cke_wait;
} tb_ctrl_t;

// Register reset values, except the shortened power-up waits
function automatic tb_ctrl_t ctrl_defaults();
  tb_ctrl_t ctrl;
  ctrl.page_policy0   = 1;
  ctrl.page_policy1   = 1;
  ctrl.page_timer     = 64;
`ifdef OPD_TB_SIZES_SMALL
  // Same fractions of the 16-entry write queue
  ctrl.wr_hi_wm       = 12;
  ctrl.wr_lo_wm       = 4;
`else
  ctrl.wr_hi_wm       = 48;
  ctrl.wr_lo_wm       = 16;
`endif
  ctrl.drain_min      = 8;
  ctrl.drain_max      = 64;
  ctrl.rank_run       = 16;
  ctrl.urgent_port    = 0;
  ctrl.urgent_port_en = 0;
  ctrl.qos_thresh     = 11;
  ctrl.qos_en         = 0;
  ctrl.interleave_off = 0;
  ctrl.age_urgent     = 32;
  ctrl.age_read       = 1024;
  ctrl.age_write      = 2048;
  ctrl.age_scrub      = 4096;
  ctrl.bank_hash      = 0;
  ctrl.reserved_row_sel = 0;
  ctrl.refresh_en     = 1;
  ctrl.pull_in        = 1;
  ctrl.reset_low      = 2;
  ctrl.cke_wait       = 4;
  return ctrl;
endfunction

typedef struct {
  bit [11:0] offset;
  bit [31:0] value;
  bit        locked;
} tb_reg_t;

function automatic bit [31:0] pack4(int b0, int b1, int b2, int b3);
  return {8'(b3), 8'(b2), 8'(b1), 8'(b0)};
endfunction

function automatic bit [31:0] pack2(int lo, int hi);
  return {16'(hi), 16'(lo)};
endfunction

// Every configuration register in programming order
function automatic void reg_image(tb_dram_cfg_t cfg, tb_ctrl_t ctrl, ref tb_reg_t regs[$]);
  tb_mr_set_t mr;
  int         ref_code;
  mr       = mr_values(cfg);
  ref_code = (cfg.ref_mode == 4) ? 2 : (cfg.ref_mode == 2) ? 1 : 0;
  regs.delete();

  regs.push_back('{12'h010, pack4(cfg.rcd, cfg.rp, cfg.ras, cfg.rc), 1});
  regs.push_back('{12'h014, pack4(cfg.rtp, cfg.wr, cfg.rrd_s, cfg.rrd_l), 1});
  regs.push_back('{12'h018, pack4(cfg.faw, cfg.ccd_s, cfg.ccd_l, cfg.wtr_s), 1});
  regs.push_back('{12'h01C, pack4(cfg.wtr_l, cfg.mrd, cfg.mod, cfg.cke), 1});
  regs.push_back('{12'h020, pack4(cfg.xp, cfg.zqcs, cfg.cksre, cfg.cksrx), 1});
  regs.push_back('{12'h024, {16'(cfg.refi), 8'h00, 8'(cfg.ckesr)}, 1});
  regs.push_back('{12'h028, {5'h0, 11'(cfg.rfc2), 5'h0, 11'(cfg.rfc1)}, 1});
  regs.push_back('{12'h02C, {5'h0, 11'(cfg.xs), 5'h0, 11'(cfg.rfc4)}, 1});
  regs.push_back('{12'h030, {5'h0, 11'(cfg.zqinit), 5'h0, 11'(cfg.xsdll)}, 1});
  regs.push_back('{12'h034, {5'h0, 11'(cfg.xpr), 5'h0, 11'(cfg.zqoper)}, 1});
  regs.push_back(
      '{RegLat,
      {4'(cfg.rd_dbi_add), 4'(cfg.pl), 2'h0, 6'(cfg.al), 2'h0, 6'(cfg.cwl), 2'h0, 6'(cfg.cl)}, 1});
  regs.push_back('{RegTurn, pack4(cfg.rtw, cfg.rtr_rank, cfg.wtw_rank, cfg.wtr_rank), 1});
  regs.push_back('{RegPhy,
                 {12'h0, 4'(cfg.phy_rdlat), 2'h0, 6'(cfg.rddata_en), 2'h0, 6'(cfg.phy_wrlat)}, 1});
  regs.push_back('{RegPhase,
                 {24'h0, 2'(cfg.pre_phase), 2'(cfg.act_phase), 2'(cfg.wr_phase), 2'(cfg.rd_phase)},
                 1});
  regs.push_back('{RegMap,
                 {
                   27'h0,
                   1'(ctrl.bank_hash),
                   1'b0,
                   (ctrl.reserved_row_sel != 0) ? 2'd3 : 2'(cfg.row_bits - 15),
                   1'(cfg.two_ranks)
                 },
                 1});
  regs.push_back('{RegPage,
                 {16'(ctrl.page_timer), 12'h0, 2'(ctrl.page_policy1), 2'(ctrl.page_policy0)}, 0});
  regs.push_back('{RegSched,
                 {
                   1'b0,
                   7'(ctrl.drain_max),
                   1'b0,
                   7'(ctrl.drain_min),
                   1'b0,
                   7'(ctrl.wr_lo_wm),
                   1'b0,
                   7'(ctrl.wr_hi_wm)
                 },
                 0});
  regs.push_back('{RegSched2, {24'h0, 8'(ctrl.rank_run)}, 0});
  regs.push_back('{RegQos,
                 {
                   16'h0,
                   4'(ctrl.interleave_off),
                   3'h0,
                   1'(ctrl.qos_en),
                   4'(ctrl.qos_thresh),
                   1'b0,
                   1'(ctrl.urgent_port_en),
                   2'(ctrl.urgent_port)
                 },
                 0});
  regs.push_back('{RegAge0, pack2(ctrl.age_urgent, ctrl.age_read), 0});
  regs.push_back('{RegAge1, pack2(ctrl.age_write, ctrl.age_scrub), 0});
  regs.push_back('{RegRef, {28'h0, 1'(ctrl.pull_in), 2'(ref_code), 1'(ctrl.refresh_en)}, 1});
  regs.push_back('{RegFeat, {29'h0, 1'(cfg.parity), 1'(cfg.rd_dbi), 1'(cfg.wr_dbi)}, 1});
  for (int k = 0; k < 7; k++) regs.push_back('{12'(RegMr0 + 4 * k), {14'h0, mr[k]}, 1});
  regs.push_back('{RegInitWait, pack2(ctrl.reset_low, ctrl.cke_wait), 1});
endfunction
