// =============================================================================
// tb_dram_pkg.sv : DRAM configuration, presets and command types
// =============================================================================
//
// Interface notes (shared with the top-level testbench):
//   tb_dram_cfg_t, ddr4_3200(), ddr4_1600(), mr_values(), with_rd_dbi(),
//   tb_cmd_e, tb_cmd_t and tb_line_t are fixed. New fields may be appended to
//   tb_dram_cfg_t, and a change of meaning is recorded here.
//   init_reset_ck and init_cke_ck must be set to the shortened INIT_WAIT values
//   (units of 16 cycles times 64 nCK) when a test shortens initialization.
//   Appended since first release: odt_wr0, odt_wr1, odt_rd0 and odt_rd1 (the
//   ODT register). mr_values() now also sets RTT_WR and VrefDQ, so that the
//   DDR4-3200 preset gives the MR reset values.

package tb_dram_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // Every timing in nCK, PHY latencies as in the PHY register
  typedef struct {
    // clock period
    int tck_ps;

    // bank and bank group
    int rcd;
    int rp;
    int ras;
    int rc;
    int rtp;
    int wr;
    int rrd_s;
    int rrd_l;
    int faw;
    int ccd_s;
    int ccd_l;
    int wtr_s;
    int wtr_l;

    // refresh, power and calibration
    int rfc1;
    int rfc2;
    int rfc4;
    int refi;
    int xp;
    int xs;
    int xsdll;
    int mod;
    int mrd;
    int zqcs;
    int zqinit;
    int zqoper;
    int cke;
    int ckesr;
    int cksre;
    int cksrx;
    int xpr;

    // latencies and turnarounds
    int cl;
    int cwl;
    int al;
    int pl;
    int rd_dbi_add;
    int rtw;
    int rtr_rank;
    int wtw_rank;
    int wtr_rank;

    // PHY, phy_rdlat in controller cycles
    int phy_wrlat;
    int rddata_en;
    int phy_rdlat;
    int rd_phase;
    int wr_phase;
    int act_phase;
    int pre_phase;

    // geometry
    int two_ranks;
    int row_bits;

    // features
    int wr_dbi;
    int rd_dbi;
    int parity;
    int ref_mode;

    // CA parity device timing
    int par_unknown;
    int par_alert_on;
    int par_alert_pw_min;
    int par_alert_pw_max;

    // power-up waits checked by the device
    int init_reset_ck;
    int init_cke_ck;

    // model options
    int check_refresh;

    // ODT register, bit r of odt_wrN asserts ODT of rank r for a write to rank N
    int odt_wr0;
    int odt_wr1;
    int odt_rd0;
    int odt_rd1;
  } tb_dram_cfg_t;

  // MRk at index k, same layout as the MR registers
  typedef logic [6:0][17:0] tb_mr_set_t;

  // One BL8 burst, beat b at index b, lane l at bits 8l+7:8l
  typedef logic [7:0][71:0] tb_line_t;

  // DFI signals seen by the PHY in one controller cycle
  typedef struct {
    bit                rst_n;
    logic [3:0][17:0]  address;
    logic [3:0][1:0]   bg;
    logic [3:0][1:0]   ba;
    logic [3:0]        act_n;
    logic [3:0][1:0]   cs_n;
    logic [3:0][1:0]   cke;
    logic [3:0][1:0]   odt;
    logic [3:0]        reset_n;
    logic [3:0]        parity_in;
    logic [3:0]        wrdata_en;
    logic [3:0][143:0] wrdata;
    logic [3:0][17:0]  wrdata_dbi_n;
    logic [3:0]        rddata_en;
    logic              init_start;
    logic              ctrlupd_req;
    logic              phyupd_ack;
    logic              lp_ctrl_req;
  } tb_dfi_in_t;

  // PHY outputs for one controller cycle
  typedef struct {
    logic [3:0]        alert_n;
    logic [3:0]        rddata_valid;
    logic [3:0][143:0] rddata;
    logic [3:0][17:0]  rddata_dbi_n;
    logic              init_complete;
    logic              ctrlupd_ack;
    logic              phyupd_req;
    logic [1:0]        phyupd_type;
    logic              lp_ctrl_ack;
  } tb_dfi_out_t;

  // ===========================================================================
  // Commands
  // ===========================================================================

  typedef enum int {
    CmdDes,
    CmdAct,
    CmdRd,
    CmdRda,
    CmdWr,
    CmdWra,
    CmdPre,
    CmdPrea,
    CmdRef,
    CmdSre,
    CmdSrx,
    CmdPde,
    CmdPdx,
    CmdMrs,
    CmdZqcs,
    CmdZqcl,
    CmdAny
  } tb_cmd_e;

  localparam int NumCmdKinds = 17;

  // t is the DRAM clock of the command, 4c+p on the DFI
  typedef struct {
    tb_cmd_e kind;
    int      rank;
    int      bg;
    int      ba;
    int      row;
    int      col;
    int      mr;
    int      op;
    longint  t;
  } tb_cmd_t;

  // Timing rules, named for messages
  typedef enum int {
    RuleNone,
    RuleRfc,
    RuleMrd,
    RuleMod,
    RuleZqcs,
    RuleZqcl,
    RuleZqoper,
    RuleXp,
    RuleXsdll,
    RuleDllk,
    RuleXs,
    RuleRp,
    RuleRc,
    RuleRrdS,
    RuleRrdL,
    RuleFaw,
    RuleRcd,
    RuleCcdS,
    RuleCcdL,
    RuleWtrS,
    RuleWtrL,
    RuleRtrRank,
    RuleWtrRank,
    RuleRtw,
    RuleWtwRank,
    RuleRas,
    RuleRtp,
    RuleWr,
    RuleCke,
    RuleRdpden,
    RuleWrpden,
    RuleWrapden,
    RuleMrspden,
    RulePd,
    RuleCkesr
  } tb_rule_e;

  function automatic string rule_name(tb_rule_e rule);
    case (rule)
      RuleRfc:     return "tRFC";
      RuleMrd:     return "tMRD";
      RuleMod:     return "tMOD";
      RuleZqcs:    return "tZQCS";
      RuleZqcl:    return "tZQinit/tZQoper";
      RuleZqoper:  return "tZQoper";
      RuleXp:      return "tXP";
      RuleXsdll:   return "tXSDLL";
      RuleDllk:    return "tDLLK";
      RuleXs:      return "tXS";
      RuleRp:      return "tRP";
      RuleRc:      return "tRC";
      RuleRrdS:    return "tRRD_S";
      RuleRrdL:    return "tRRD_L";
      RuleFaw:     return "tFAW";
      RuleRcd:     return "tRCD";
      RuleCcdS:    return "tCCD_S";
      RuleCcdL:    return "tCCD_L";
      RuleWtrS:    return "tWTR_S";
      RuleWtrL:    return "tWTR_L";
      RuleRtrRank: return "rtr_rank";
      RuleWtrRank: return "wtr_rank";
      RuleRtw:     return "rtw";
      RuleWtwRank: return "wtw_rank";
      RuleRas:     return "tRAS";
      RuleRtp:     return "tRTP";
      RuleWr:      return "tWR";
      RuleCke:     return "tCKE";
      RuleRdpden:  return "tRDPDEN";
      RuleWrpden:  return "tWRPDEN";
      RuleWrapden: return "tWRAPDEN";
      RuleMrspden: return "tMRSPDEN";
      RulePd:      return "tPD";
      RuleCkesr:   return "tCKESR";
      default:     return "";
    endcase
  endfunction

  function automatic string cmd_name(tb_cmd_e kind);
    case (kind)
      CmdDes:  return "DES";
      CmdAct:  return "ACT";
      CmdRd:   return "RD";
      CmdRda:  return "RDA";
      CmdWr:   return "WR";
      CmdWra:  return "WRA";
      CmdPre:  return "PRE";
      CmdPrea: return "PREA";
      CmdRef:  return "REF";
      CmdSre:  return "SRE";
      CmdSrx:  return "SRX";
      CmdPde:  return "PDE";
      CmdPdx:  return "PDX";
      CmdMrs:  return "MRS";
      CmdZqcs: return "ZQCS";
      CmdZqcl: return "ZQCL";
      default: return "ANY";
    endcase
  endfunction

  function automatic string cmd_text(tb_cmd_t cmd);
    case (cmd.kind)
      CmdAct:
        return $sformatf("ACT r%0d bg%0d ba%0d row 0x%0h", cmd.rank, cmd.bg, cmd.ba, cmd.row);
      CmdRd, CmdRda, CmdWr, CmdWra:
        return $sformatf("%s r%0d bg%0d ba%0d col 0x%0h", cmd_name(cmd.kind), cmd.rank, cmd.bg,
                         cmd.ba, cmd.col);
      CmdPre:
        return $sformatf("PRE r%0d bg%0d ba%0d", cmd.rank, cmd.bg, cmd.ba);
      CmdMrs:
        return $sformatf("MRS r%0d MR%0d 0x%05h", cmd.rank, cmd.mr, cmd.op);
      default:
        return $sformatf("%s r%0d", cmd_name(cmd.kind), cmd.rank);
    endcase
  endfunction

  // Command of a phase with CS_n low, CmdAny for NOP and reserved codes
  function automatic tb_cmd_e decode_cmd(logic act_n, logic [17:0] addr);
    if (!act_n) return CmdAct;
    case (addr[16:14])
      3'b101:  return addr[10] ? CmdRda : CmdRd;
      3'b100:  return addr[10] ? CmdWra : CmdWr;
      3'b010:  return addr[10] ? CmdPrea : CmdPre;
      3'b001:  return CmdRef;
      3'b000:  return CmdMrs;
      3'b110:  return addr[10] ? CmdZqcl : CmdZqcs;
      default: return CmdAny;
    endcase
  endfunction

  // XOR of the covered pins and the parity bit, zero when correct
  function automatic logic parity_check(logic act_n, logic [17:0] addr, logic [1:0] bg,
                                        logic [1:0] ba, logic parity);
    return act_n ^ (^addr) ^ (^bg) ^ (^ba) ^ parity;
  endfunction

  function automatic bit is_cas(tb_cmd_e kind);
    return kind inside {CmdRd, CmdRda, CmdWr, CmdWra};
  endfunction

  function automatic bit is_read(tb_cmd_e kind);
    return kind inside {CmdRd, CmdRda};
  endfunction

  function automatic bit is_write(tb_cmd_e kind);
    return kind inside {CmdWr, CmdWra};
  endfunction

  // ===========================================================================
  // Derived latencies
  // ===========================================================================

  function automatic int write_latency(tb_dram_cfg_t cfg);
    return cfg.al + cfg.cwl + (cfg.parity != 0 ? cfg.pl : 0);
  endfunction

  function automatic int read_latency(tb_dram_cfg_t cfg);
    return cfg.al + cfg.cl + (cfg.parity != 0 ? cfg.pl : 0) + (cfg.rd_dbi != 0 ? cfg.rd_dbi_add : 0);
  endfunction

  function automatic int rfc(tb_dram_cfg_t cfg);
    case (cfg.ref_mode)
      2:       return cfg.rfc2;
      4:       return cfg.rfc4;
      default: return cfg.rfc1;
    endcase
  endfunction

  // Phases that put every burst on phase 0 of a DFI cycle
  function automatic void set_cas_phases(ref tb_dram_cfg_t cfg);
    cfg.rd_phase = (4 - cfg.rddata_en % 4) % 4;
    cfg.wr_phase = (4 - cfg.phy_wrlat % 4) % 4;
  endfunction

  // Empty string when the configuration is usable
  function automatic string cfg_problem(tb_dram_cfg_t cfg);
    int wl = write_latency(cfg);
    int rl = read_latency(cfg);
    if ((cfg.rd_phase + cfg.rddata_en) % 4 != 0) return "rd_phase + rddata_en not a multiple of 4";
    if ((cfg.wr_phase + cfg.phy_wrlat) % 4 != 0) return "wr_phase + phy_wrlat not a multiple of 4";
    if (cfg.act_phase == cfg.pre_phase) return "act_phase equals pre_phase";
    if (cfg.act_phase inside {cfg.rd_phase, cfg.wr_phase}) return "act_phase equals a CAS phase";
    if (cfg.pre_phase inside {cfg.rd_phase, cfg.wr_phase}) return "pre_phase equals a CAS phase";
    if (cfg.phy_rdlat < 1) return "phy_rdlat below 1";
    if (cfg.phy_wrlat > wl) return "phy_wrlat above the write latency";
    if (cfg.rddata_en > rl) return "rddata_en above the read latency";
    if (cfg.rtw < rl + 4 - wl + 2) return "rtw below RL + 4 - WL + 2";
    if (!(cfg.ref_mode inside {1, 2, 4})) return "ref_mode not 1, 2 or 4";
    if (cfg.row_bits < 15 || cfg.row_bits > 17) return "row_bits outside 15 to 17";
    return "";
  endfunction

  // ===========================================================================
  // Presets
  // ===========================================================================

  // 8 Gb x8, equal to the register reset values
  function automatic tb_dram_cfg_t ddr4_3200();
    tb_dram_cfg_t cfg;
    cfg.tck_ps           = 625;

    cfg.rcd              = 22;
    cfg.rp               = 22;
    cfg.ras              = 52;
    cfg.rc               = 74;
    cfg.rtp              = 12;
    cfg.wr               = 24;
    cfg.rrd_s            = 4;
    cfg.rrd_l            = 8;
    cfg.faw              = 34;
    cfg.ccd_s            = 4;
    cfg.ccd_l            = 8;
    cfg.wtr_s            = 4;
    cfg.wtr_l            = 12;

    cfg.rfc1             = 560;
    cfg.rfc2             = 416;
    cfg.rfc4             = 256;
    cfg.refi             = 12480;
    cfg.xp               = 10;
    cfg.xs               = 576;
    cfg.xsdll            = 1024;
    cfg.mod              = 24;
    cfg.mrd              = 8;
    cfg.zqcs             = 128;
    cfg.zqinit           = 1024;
    cfg.zqoper           = 512;
    cfg.cke              = 8;
    cfg.ckesr            = 9;
    cfg.cksre            = 16;
    cfg.cksrx            = 16;
    cfg.xpr              = 576;

    cfg.cl               = 22;
    cfg.cwl              = 16;
    cfg.al               = 0;
    cfg.pl               = 6;
    cfg.rd_dbi_add       = 0;
    cfg.rtw              = 14;
    cfg.rtr_rank         = 6;
    cfg.wtw_rank         = 6;
    cfg.wtr_rank         = 4;

    cfg.phy_wrlat        = 17;
    cfg.rddata_en        = 23;
    cfg.phy_rdlat        = 2;
    cfg.rd_phase         = 1;
    cfg.wr_phase         = 3;
    cfg.act_phase        = 0;
    cfg.pre_phase        = 2;

    cfg.two_ranks        = 0;
    cfg.row_bits         = 16;

    cfg.wr_dbi           = 0;
    cfg.rd_dbi           = 0;
    cfg.parity           = 1;
    cfg.ref_mode         = 1;

    // PL, PL + 6 ns, 96 to 192 nCK
    cfg.par_unknown      = 6;
    cfg.par_alert_on     = 16;
    cfg.par_alert_pw_min = 96;
    cfg.par_alert_pw_max = 192;

    // 200 us and 500 us
    cfg.init_reset_ck    = 320000;
    cfg.init_cke_ck      = 800000;

    // refresh is not issued by the controller yet
    cfg.check_refresh    = 0;

    cfg.odt_wr0          = 1;
    cfg.odt_wr1          = 2;
    cfg.odt_rd0          = 0;
    cfg.odt_rd1          = 0;
    return cfg;
  endfunction

  // 8 Gb x8 at tCK 1.25 ns
  function automatic tb_dram_cfg_t ddr4_1600();
    tb_dram_cfg_t cfg = ddr4_3200();
    cfg.tck_ps           = 1250;

    cfg.rcd              = 11;
    cfg.rp               = 11;
    cfg.ras              = 28;
    cfg.rc               = 39;
    cfg.rtp              = 6;
    cfg.wr               = 12;
    cfg.rrd_s            = 4;
    cfg.rrd_l            = 5;
    cfg.faw              = 20;
    cfg.ccd_s            = 4;
    cfg.ccd_l            = 5;
    cfg.wtr_s            = 2;
    cfg.wtr_l            = 6;

    cfg.rfc1             = 280;
    cfg.rfc2             = 208;
    cfg.rfc4             = 128;
    cfg.refi             = 6240;
    cfg.xp               = 5;
    cfg.xs               = 288;
    cfg.xsdll            = 597;
    cfg.mod              = 24;
    cfg.mrd              = 8;
    cfg.zqcs             = 64;
    cfg.zqinit           = 512;
    cfg.zqoper           = 256;
    cfg.cke              = 4;
    cfg.ckesr            = 5;
    cfg.cksre            = 8;
    cfg.cksrx            = 8;
    cfg.xpr              = 288;

    // WL 13, RL 15
    cfg.cl               = 11;
    cfg.cwl              = 9;
    cfg.al               = 0;
    cfg.pl               = 4;
    cfg.rd_dbi_add       = 0;
    cfg.rtw              = 8;
    cfg.rtr_rank         = 6;
    cfg.wtw_rank         = 6;
    cfg.wtr_rank         = 4;

    // the CAS phases differ, so ACT and PRE take the other two
    cfg.phy_wrlat        = 8;
    cfg.rddata_en        = 10;
    cfg.phy_rdlat        = 2;
    cfg.rd_phase         = 2;
    cfg.wr_phase         = 0;
    cfg.act_phase        = 1;
    cfg.pre_phase        = 3;

    // PL, PL + 6 ns, 48 to 96 nCK
    cfg.par_unknown      = 4;
    cfg.par_alert_on     = 9;
    cfg.par_alert_pw_min = 48;
    cfg.par_alert_pw_max = 96;

    cfg.init_reset_ck    = 160000;
    cfg.init_cke_ck      = 400000;
    return cfg;
  endfunction

  // Read DBI adds 2 nCK to CL up to DDR4-2133 and 3 nCK above it. The read
  // enable and the turnaround grow with it, and the CAS phases are redone.
  function automatic tb_dram_cfg_t with_rd_dbi(tb_dram_cfg_t base);
    tb_dram_cfg_t cfg = base;
    int add = (cfg.tck_ps >= 937) ? 2 : 3;
    cfg.rd_dbi     = 1;
    cfg.rd_dbi_add = add;
    cfg.rddata_en  = base.rddata_en + add;
    cfg.rtw        = base.rtw + add;
    set_cas_phases(cfg);
    return cfg;
  endfunction

  // ===========================================================================
  // Mode registers
  // ===========================================================================

  // MR0 A12, A6:A4, A2 as a 5-bit code
  function automatic int cl_code(int cl);
    case (cl)
      9:       return 'b00000;
      10:      return 'b00001;
      11:      return 'b00010;
      12:      return 'b00011;
      13:      return 'b00100;
      14:      return 'b00101;
      15:      return 'b00110;
      16:      return 'b00111;
      18:      return 'b01000;
      20:      return 'b01001;
      22:      return 'b01010;
      24:      return 'b01011;
      23:      return 'b01100;
      17:      return 'b01101;
      19:      return 'b01110;
      21:      return 'b01111;
      25:      return 'b10000;
      26:      return 'b10001;
      27:      return 'b10010;
      28:      return 'b10011;
      29:      return 'b10100;
      30:      return 'b10101;
      31:      return 'b10110;
      32:      return 'b10111;
      default: return -1;
    endcase
  endfunction

  // MR0 A13, A11:A9, WR = 2 RTP
  function automatic int wr_code(int wr);
    case (wr)
      10:      return 'b0000;
      12:      return 'b0001;
      14:      return 'b0010;
      16:      return 'b0011;
      18:      return 'b0100;
      20:      return 'b0101;
      24:      return 'b0110;
      22:      return 'b0111;
      26:      return 'b1000;
      28:      return 'b1001;
      default: return -1;
    endcase
  endfunction

  // MR2 A5:A3
  function automatic int cwl_code(int cwl);
    case (cwl)
      9:       return 'b000;
      10:      return 'b001;
      11:      return 'b010;
      12:      return 'b011;
      14:      return 'b100;
      16:      return 'b101;
      18:      return 'b110;
      20:      return 'b111;
      default: return -1;
    endcase
  endfunction

  // MR5 A2:A0
  function automatic int pl_code(int pl);
    case (pl)
      0:       return 'b000;
      4:       return 'b001;
      5:       return 'b010;
      6:       return 'b011;
      8:       return 'b100;
      default: return -1;
    endcase
  endfunction

  function automatic int decode_cl(logic [17:0] mr0);
    for (int cl = 9; cl <= 32; cl++) begin
      if (cl_code(cl) == int'({mr0[12], mr0[6:4], mr0[2]})) return cl;
    end
    return -1;
  endfunction

  function automatic int decode_wr(logic [17:0] mr0);
    for (int wr = 10; wr <= 28; wr++) begin
      if (wr_code(wr) == int'({mr0[13], mr0[11:9]})) return wr;
    end
    return -1;
  endfunction

  function automatic int decode_cwl(logic [17:0] mr2);
    for (int cwl = 9; cwl <= 20; cwl++) begin
      if (cwl_code(cwl) == int'(mr2[5:3])) return cwl;
    end
    return -1;
  endfunction

  function automatic int decode_pl(logic [17:0] mr5);
    case (mr5[2:0])
      3'b000:  return 0;
      3'b001:  return 4;
      3'b010:  return 5;
      3'b011:  return 6;
      3'b100:  return 8;
      default: return -1;
    endcase
  endfunction

  // AL is 0, CL-1 or CL-2
  function automatic int decode_al(logic [17:0] mr1, int cl);
    case (mr1[4:3])
      2'b00:   return 0;
      2'b01:   return cl - 1;
      2'b10:   return cl - 2;
      default: return -1;
    endcase
  endfunction

  // MR3 A8:A6, fixed 1x, 2x or 4x
  function automatic int decode_ref_mode(logic [17:0] mr3);
    case (mr3[8:6])
      3'b000:  return 1;
      3'b001:  return 2;
      3'b010:  return 4;
      default: return -1;
    endcase
  endfunction

  // Opcodes for the init sequence: BL8, DLL on and reset, RZQ/7 drive,
  // RTT_WR RZQ/2, 1 nCK preambles, VrefDQ range 1 setting 25. The DDR4-3200
  // preset gives the reset values of the MR registers.
  function automatic tb_mr_set_t mr_values(tb_dram_cfg_t cfg);
    tb_mr_set_t mr = '0;
    int code;

    // MR0
    code = cl_code(cfg.cl);
    mr[0][12]    = code[4];
    mr[0][6:4]   = code[3:1];
    mr[0][2]     = code[0];
    mr[0][8]     = 1'b1;
    code = wr_code(cfg.wr);
    mr[0][13]    = code[3];
    mr[0][11:9]  = code[2:0];

    // MR1
    mr[1][0]     = 1'b1;
    if (cfg.al == cfg.cl - 1) mr[1][4:3] = 2'b01;
    else if (cfg.al == cfg.cl - 2) mr[1][4:3] = 2'b10;

    // MR2
    mr[2][5:3]   = 3'(cwl_code(cfg.cwl));
    mr[2][11:9]  = 3'b001;

    // MR3
    mr[3][8:6]   = (cfg.ref_mode == 4) ? 3'b010 : (cfg.ref_mode == 2) ? 3'b001 : 3'b000;

    // MR5
    mr[5][2:0]   = (cfg.parity != 0) ? 3'(pl_code(cfg.pl)) : 3'b000;
    mr[5][11]    = (cfg.wr_dbi != 0);
    mr[5][12]    = (cfg.rd_dbi != 0);

    // MR6
    mr[6][12:10] = 3'(cfg.ccd_l - 4);
    mr[6][5:0]   = 6'd25;
    return mr;
  endfunction

  // Empty string when the opcodes encode the configuration
  function automatic string mr_problem(tb_dram_cfg_t cfg, tb_mr_set_t mr);
    int cl = decode_cl(mr[0]);
    if (mr[0][1:0] != 2'b00) return "MR0 burst length is not fixed BL8";
    if (cl != cfg.cl) return $sformatf("MR0 CL %0d, configured %0d", cl, cfg.cl);
    if (decode_wr(mr[0]) != cfg.wr)
      return $sformatf("MR0 WR %0d, configured tWR %0d", decode_wr(mr[0]), cfg.wr);
    if (decode_wr(mr[0]) / 2 != cfg.rtp)
      return $sformatf("MR0 RTP %0d, configured tRTP %0d", decode_wr(mr[0]) / 2, cfg.rtp);
    if (mr[1][0] != 1'b1) return "MR1 DLL disabled";
    if (decode_al(mr[1], cl) != cfg.al)
      return $sformatf("MR1 AL %0d, configured %0d", decode_al(mr[1], cl), cfg.al);
    if (decode_cwl(mr[2]) != cfg.cwl)
      return $sformatf("MR2 CWL %0d, configured %0d", decode_cwl(mr[2]), cfg.cwl);
    if (mr[2][12]) return "MR2 write CRC enabled";
    if (decode_ref_mode(mr[3]) != cfg.ref_mode)
      return $sformatf("MR3 refresh mode %0dx, configured %0dx", decode_ref_mode(mr[3]),
                       cfg.ref_mode);
    if (decode_pl(mr[5]) != ((cfg.parity != 0) ? cfg.pl : 0))
      return $sformatf("MR5 PL %0d, configured parity %0d PL %0d", decode_pl(mr[5]), cfg.parity,
                       cfg.pl);
    if (mr[5][4]) return "MR5 parity error status set";
    if (mr[5][10]) return "MR5 data mask enabled";
    if (int'(mr[5][11]) != cfg.wr_dbi) return "MR5 write DBI differs from the configuration";
    if (int'(mr[5][12]) != cfg.rd_dbi) return "MR5 read DBI differs from the configuration";
    if (int'(mr[6][12:10]) + 4 != cfg.ccd_l)
      return $sformatf("MR6 tCCD_L %0d, configured %0d", int'(mr[6][12:10]) + 4, cfg.ccd_l);
    return "";
  endfunction

  // ===========================================================================
  // Data helpers
  // ===========================================================================

  function automatic int zeros8(logic [7:0] value);
    int count = 0;
    for (int i = 0; i < 8; i++) count += (value[i] == 1'b0) ? 1 : 0;
    return count;
  endfunction

  // Inverts a lane with more than four zeros and clears its DBI_n bit
  function automatic void dbi_encode(input logic [71:0] beat, output logic [71:0] coded,
                                     output logic [8:0] dbi_n);
    for (int l = 0; l < 9; l++) begin
      if (zeros8(beat[8*l+:8]) > 4) begin
        coded[8*l+:8] = ~beat[8*l+:8];
        dbi_n[l]      = 1'b0;
      end else begin
        coded[8*l+:8] = beat[8*l+:8];
        dbi_n[l]      = 1'b1;
      end
    end
  endfunction

  function automatic logic [71:0] dbi_decode(logic [71:0] coded, logic [8:0] dbi_n);
    logic [71:0] beat;
    for (int l = 0; l < 9; l++) beat[8*l+:8] = dbi_n[l] ? coded[8*l+:8] : ~coded[8*l+:8];
    return beat;
  endfunction

  // ===========================================================================
  // Classes
  // ===========================================================================

`include "tb_dram_timing.svh"
`include "tb_ddr4_rank.svh"
`include "tb_dfi_phy_model.svh"

endpackage
