// =============================================================================
// tb_cq_pkg.sv : configurations for the queue unit testbench
// =============================================================================

package tb_cq_pkg;
  import opd_pkg::*;

  typedef logic [$bits(opd_daddr_t)-1:0] tb_line_key_t;

  // ===========================================================================
  // Register reset values, DDR4-3200
  // ===========================================================================

  function automatic opd_cfg_t reset_cfg();
    opd_cfg_t c;
    c = '0;

    // TIM0 to TIM9
    c.tim.rcd    = 22;
    c.tim.rp     = 22;
    c.tim.ras    = 52;
    c.tim.rc     = 74;
    c.tim.rtp    = 12;
    c.tim.wr     = 24;
    c.tim.rrd_s  = 4;
    c.tim.rrd_l  = 8;
    c.tim.faw    = 34;
    c.tim.ccd_s  = 4;
    c.tim.ccd_l  = 8;
    c.tim.wtr_s  = 4;
    c.tim.wtr_l  = 12;
    c.tim.mrd    = 8;
    c.tim.mod    = 24;
    c.tim.cke    = 8;
    c.tim.xp     = 10;
    c.tim.zqcs   = 128;
    c.tim.cksre  = 16;
    c.tim.cksrx  = 16;
    c.tim.ckesr  = 9;
    c.tim.refi   = 12480;
    c.tim.rfc1   = 560;
    c.tim.rfc2   = 416;
    c.tim.rfc4   = 256;
    c.tim.xs     = 576;
    c.tim.xsdll  = 1024;
    c.tim.zqinit = 1024;
    c.tim.zqoper = 512;
    c.tim.xpr    = 576;

    // LAT, TURN
    c.lat.cl       = 22;
    c.lat.cwl      = 16;
    c.lat.al       = 0;
    c.lat.pl       = 6;
    c.lat.rd_dbi_add = 0;
    c.lat.rtw      = 14;
    c.lat.rtr_rank = 6;
    c.lat.wtw_rank = 6;
    c.lat.wtr_rank = 4;

    // PHY, PHASE
    c.phy.phy_wrlat = 17;
    c.phy.rddata_en = 23;
    c.phy.phy_rdlat = 2;
    c.phy.rd_phase  = 1;
    c.phy.wr_phase  = 3;
    c.phy.act_phase = 0;
    c.phy.pre_phase = 2;

    // MAP, PAGE
    c.map.two_ranks    = 1'b0;
    c.map.row_sel      = 2'd1;
    c.map.bank_hash    = 1'b0;
    c.page.policy[0]   = PageClosed;
    c.page.policy[1]   = PageClosed;
    c.page.timer       = 64;

    // SCHED, SCHED2, QOS
    c.sched.wr_hi_wm   = 48;
    c.sched.wr_lo_wm   = 16;
    c.sched.drain_min  = 8;
    c.sched.drain_max  = 64;
    c.sched.rank_run   = 16;
    c.qos.urgent_port    = 0;
    c.qos.urgent_port_en = 1'b0;
    c.qos.qos_thresh     = 11;
    c.qos.qos_en         = 1'b0;

    // AGE0, AGE1
    c.age.urgent = 32;
    c.age.read   = 1024;
    c.age.write  = 2048;
    c.age.scrub  = 4096;

    // REF, ZQ, PWR, PWR2, CTRLUPD
    c.refresh.enable  = 1'b1;
    c.refresh.mode    = Ref1x;
    c.refresh.pull_in = 1'b1;
    c.pwr.zq_en            = 1'b1;
    c.pwr.zq_interval      = 24'h04_0000;
    c.pwr.pd_idle          = 256;
    c.pwr.sr_idle          = 16'hFFFF;
    c.pwr.ctrlupd_interval = 24'h01_0000;

    // SCRUB, SCRUB_START, SCRUB_END
    c.scrub.interval = 24'h00_4000;
    c.scrub.start    = '0;
    c.scrub.stop     = 30'h3FFF_FFFF;

    // FEAT, ALERT, ODT
    c.feat.parity       = 1'b1;
    c.feat.alert_window = 16;
    c.feat.alert_retry  = 3;
    c.odt.wr[0]         = 2'b01;
    c.odt.wr[1]         = 2'b10;

    // INIT_WAIT, MR0 to MR6
    c.init.reset_low = 5000;
    c.init.cke_wait  = 12500;
    c.mr[0]          = 18'h0_0D50;
    c.mr[1]          = 18'h0_0001;
    c.mr[2]          = 18'h0_0228;
    c.mr[3]          = 18'h0_0000;
    c.mr[4]          = 18'h0_0000;
    c.mr[5]          = 18'h0_0003;
    c.mr[6]          = 18'h0_1019;
    return c;
  endfunction

  // ===========================================================================
  // Random small timings
  // ===========================================================================

  // Every value keeps the phase equations and the rtw lower bound
  function automatic opd_cfg_t random_cfg();
    opd_cfg_t c;
    int       rl;
    int       wl;
    int       free_phases[$];
    c = reset_cfg();

    c.tim.rcd   = TimW'($urandom_range(10, 2));
    c.tim.rp    = TimW'($urandom_range(10, 2));
    c.tim.ras   = TimW'($urandom_range(16, 4));
    c.tim.rc    = TimW'(c.tim.ras + c.tim.rp + $urandom_range(4, 0));
    c.tim.rtp   = TimW'($urandom_range(6, 2));
    c.tim.wr    = TimW'($urandom_range(8, 2));
    c.tim.rrd_s = TimW'($urandom_range(4, 2));
    c.tim.rrd_l = TimW'(c.tim.rrd_s + $urandom_range(2, 0));
    c.tim.faw   = TimW'(4 * c.tim.rrd_s + $urandom_range(8, 0));
    c.tim.ccd_s = 4;
    c.tim.ccd_l = TimW'($urandom_range(8, 4));
    c.tim.wtr_s = TimW'($urandom_range(4, 2));
    c.tim.wtr_l = TimW'(c.tim.wtr_s + $urandom_range(4, 0));
    c.tim.rfc1  = TimLongW'($urandom_range(60, 8));

    c.lat.cl  = LatW'($urandom_range(14, 5));
    c.lat.cwl = LatW'($urandom_range(c.lat.cl, 5));
    c.lat.al  = 0;
    c.lat.pl  = 0;
    c.feat.parity = 1'b0;
    rl = c.lat.cl;
    wl = c.lat.cwl;
    c.lat.rtw      = TimW'(rl + 4 - wl + 2 + $urandom_range(2, 0));
    c.lat.rtr_rank = TimW'($urandom_range(6, 2));
    c.lat.wtw_rank = TimW'($urandom_range(6, 2));
    c.lat.wtr_rank = TimW'($urandom_range(6, 2));

    c.phy.rddata_en = LatW'(rl - $urandom_range(3, 1));
    c.phy.phy_wrlat = LatW'(wl - $urandom_range(3, 1));
    c.phy.phy_rdlat = 4'($urandom_range(3, 1));
    c.phy.rd_phase  = 2'((4 - c.phy.rddata_en % 4) % 4);
    c.phy.wr_phase  = 2'((4 - c.phy.phy_wrlat % 4) % 4);
    for (int p = 0; p < 4; p++) begin
      if (p != c.phy.rd_phase && p != c.phy.wr_phase) free_phases.push_back(p);
    end
    free_phases.shuffle();
    c.phy.act_phase = 2'(free_phases[0]);
    c.phy.pre_phase = 2'(free_phases[1]);

    c.map.two_ranks = 1'($urandom_range(1, 0));
    for (int r = 0; r < MaxRanks; r++) begin
      c.page.policy[r] = opd_page_e'($urandom_range(2, 0));
    end
    c.page.timer = 16'($urandom_range(64, 4));

    c.sched.wr_hi_wm  = 7'($urandom_range(56, 4));
    c.sched.wr_lo_wm  = 7'($urandom_range(c.sched.wr_hi_wm - 1, 0));
    c.sched.drain_min = 7'($urandom_range(16, 1));
    c.sched.drain_max = 7'($urandom_range(64, c.sched.drain_min));
    c.sched.rank_run  = 8'($urandom_range(32, 1));

    c.age.urgent = AgeW'($urandom_range(64, 8));
    c.age.read   = AgeW'($urandom_range(512, 32));
    c.age.write  = AgeW'($urandom_range(1024, 64));
    c.feat.alert_window = 8'($urandom_range(16, 4));
    return c;
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Cycle of the data return after a read CAS in issue
  function automatic int read_return(opd_cfg_t c);
    return 1 + (int'(c.phy.rd_phase) + int'(c.phy.rddata_en)) / 4 + int'(c.phy.phy_rdlat);
  endfunction

  function automatic string page_name(opd_page_e policy);
    case (policy)
      PageOpen:   return "open";
      PageClosed: return "closed";
      default:    return "timer";
    endcase
  endfunction

  function automatic string addr_text(opd_daddr_t a);
    return $sformatf("r%0d bg%0d ba%0d row %0h col %0h", a.rank, a.bg, a.ba, a.row, a.col);
  endfunction

endpackage
