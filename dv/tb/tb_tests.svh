// =============================================================================
// tb_tests.svh : test sequences, included in tb_top
// =============================================================================

// =============================================================================
// Common steps
// =============================================================================

task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

function automatic void finish_test();
  int model_errors;
  bit pass;
  if (finished) return;
  finished = 1'b1;

  foreach (master[p]) begin
    if (!master[p].idle())
      tb_log::error($sformatf(
                    "port %0d: %0d reads and %0d writes never completed",
                    p,
                    master[p].reads_open,
                    master[p].writes_open
                    ));
  end
  foreach (master[p]) master[p].end_ar_late();
  model_errors = u_phy.error_count();
  if (model_errors != 0) tb_log::error($sformatf("%0d device or PHY model errors", model_errors));

  $display("RESULT reads %0d writes %0d beats checked %0d", model.reads_checked,
           model.writes_checked, model.beats_checked);
  $display("RESULT max read latency %0d, max write latency %0d cycles", model.max_read_latency,
           model.max_write_latency);
  if (model.read_margin_terms != "")
    $display("RESULT least normal read margin %0d cycles, %0d against a bound of %0d: %s",
             model.min_read_margin, model.read_margin_latency, model.read_margin_bound,
             model.read_margin_terms);
  if (model.urgent_reads != 0)
    $display(
        "RESULT max urgent read latency %0d cycles over %0d reads",
        model.max_urgent_latency,
        model.urgent_reads
    );
  if (model.urgent_write_reads != 0)
    $display(
        "RESULT queued writes in L_U: %0d over %0d urgent reads, at most %0d in one, %0d WR without a queued write",
        model.urgent_write_lines, model.urgent_write_reads, model.urgent_write_most,
        model.writes_unmatched);
  $display("RESULT rows closed without a CAS %0d of %0d ACT, longest stretch without a CAS %0d cycles",
           u_mon.rows_unused(), u_mon.rows_opened, u_mon.gap_longest);
  audit.report(test_name, u_mon.rows_unused());
  model.print_cover();
  u_phy.report();

  pass = (tb_log::errors == 0);
  $display("TEST %s %s", test_name, pass ? "PASS" : "FAIL");
  $finish;
endfunction

// Row use counts of the monitor and the row audit start again
function automatic void clear_row_use();
  u_mon.clear_use();
  audit.clear();
endfunction

// Row use and CAS gaps of the DFI since reset or the last clear_use
function automatic void report_dfi_use(string name);
  $display("MEASURE %s rows closed without a CAS: %0d of %0d ACT (%0d by PRE, %0d by PREA)", name,
           u_mon.rows_unused(), u_mon.rows_opened, u_mon.rows_unused_pre, u_mon.rows_unused_prea);
  $display("MEASURE %s longest stretch without a CAS while requests were open: %0d cycles from cycle %0d, %0d stretches of 32 cycles or more",
           name, u_mon.gap_longest, u_mon.gap_longest_at, u_mon.gap_count_32);
endfunction

// =============================================================================
// Registers
// =============================================================================

task automatic reg_access(tb_apb_op op, bit expect_error);
  apb.access(op);
  if (op.slverr != expect_error)
    tb_log::error($sformatf(
                  "APB %s %h: pslverr %0d, expected %0d",
                  op.write ? "write" : "read",
                  op.addr,
                  op.slverr,
                  expect_error
                  ));
endtask

task automatic reg_write(bit [11:0] addr, bit [31:0] data, bit expect_error = 1'b0);
  tb_apb_op op;
  op       = new();
  op.write = 1'b1;
  op.addr  = addr;
  op.wdata = data;
  reg_access(op, expect_error);
  if (addr == RegAlert && !expect_error && data[7:0] >= 2 && data[7:0] <= 18)
    model.alert_window = int'(data[7:0]);
  if (addr == RegScrub && !expect_error && data[31]) audit.scrub_on = 1'b1;
  if (addr == RegPage && !expect_error && (data[1:0] == 2'd2 || data[3:2] == 2'd2))
    audit.page_timer_on = 1'b1;
endtask

task automatic reg_read_at(bit [11:0] addr, output bit [31:0] data, output longint when,
                           input bit expect_error = 1'b0);
  tb_apb_op op;
  op      = new();
  op.addr = addr;
  reg_access(op, expect_error);
  data = op.rdata;
  when = op.t_access;
endtask

task automatic reg_read(bit [11:0] addr, output bit [31:0] data, input bit expect_error = 1'b0);
  longint when;
  reg_read_at(addr, data, when, expect_error);
endtask

task automatic reg_expect(bit [11:0] addr, bit [31:0] expected, string what);
  bit [31:0] data;
  reg_read(addr, data);
  if (data != expected)
    tb_log::error($sformatf("%s: register %h reads %h, expected %h", what, addr, data, expected));
endtask

task automatic read_event(tb_evt_e kind, output bit [31:0] count);
  reg_read(12'(RegEvt0 + 4 * int'(kind)), count);
endtask

// =============================================================================
// Configuration and initialization
// =============================================================================

function automatic void set_config(tb_dram_cfg_t cfg, tb_ctrl_t settings);
  string problem;
  cfg.init_reset_ck = settings.reset_low * 64;
  cfg.init_cke_ck   = settings.cke_wait * 64;
  dram_cfg          = cfg;
  ctrl              = settings;
  problem           = cfg_problem(cfg);
  if (problem != "") tb_log::error($sformatf("configuration: %s", problem));
  if (settings.reserved_row_sel != 0 && cfg.row_bits != 17)
    tb_log::error($sformatf("MAP.row_sel 3 acts as 17 row bits, the device has %0d", cfg.row_bits));

  map.two_ranks = (cfg.two_ranks != 0);
  map.row_bits = cfg.row_bits;
  map.bank_hash = (settings.bank_hash != 0);
  model.age_read = settings.age_read;
  model.age_write = settings.age_write;
  audit.age_urgent = settings.age_urgent;
  model.urgent_port_en = (settings.urgent_port_en != 0);
  model.urgent_port = settings.urgent_port;
  model.qos_en = (settings.qos_en != 0);
  model.qos_thresh = settings.qos_thresh;
  foreach (model.interleave_off[p]) model.interleave_off[p] = settings.interleave_off[p];
  model.rfc_cycles = (rfc(cfg) + 3) / 4;
  model.rp_cycles = (cfg.rp + 3) / 4;
  model.mod_cycles = (cfg.mod + 3) / 4;
  model.rcd_cycles = (cfg.rcd + 3) / 4;
  model.faw_cycles = (cfg.faw + 3) / 4;
  model.ranks = 1 + (cfg.two_ranks != 0);

  // The testbench PHY has no command or alert delay
  model.alert_quiet = (cfg.par_alert_on + cfg.par_alert_pw_max - cfg.par_unknown + 6) / 4;
  foreach (model.regul_rate[p]) model.regul_rate[p] = 0;
  model.urgent_checked = (cfg.tck_ps == 625 && settings.age_urgent == 32 &&
                          settings.age_read == 1024 && settings.age_write == 2048);
endfunction

// ACT and PRE take the phases left free by the two CAS phases
function automatic void free_phases(ref tb_dram_cfg_t cfg);
  int free[$];
  for (int p = 0; p < 4; p++) if (p != cfg.rd_phase && p != cfg.wr_phase) free.push_back(p);
  cfg.act_phase = free[0];
  cfg.pre_phase = free[1];
endfunction

task automatic reset_dut(int cycles = 8);
  @(posedge clk);
  #(Settle);
  rst_n = 1'b0;
  model.alert_window = 10;
  repeat (cycles) @(posedge clk);
  #(Settle);
  rst_n = 1'b1;
endtask

task automatic program_and_init(tb_dram_cfg_t cfg, tb_ctrl_t settings);
  tb_reg_t        regs        [$];
  bit      [31:0] data;
  longint         when;
  longint         not_done_at;
  int             polls;

  set_config(cfg, settings);
  reg_image(dram_cfg, ctrl, regs);
  foreach (regs[i]) reg_write(regs[i].offset, regs[i].value);
  foreach (regs[i]) reg_expect(regs[i].offset, regs[i].value, "read back");

  reg_write(RegCtrl, 32'h1);
  not_done_at = longint'(tb_log::cycle);
  polls       = 0;
  data        = '0;
  while (!data[1] && polls < 4000) begin
    reg_read_at(RegStatus, data, when);
    if (!data[1]) not_done_at = when;
    polls++;
    if (!data[1]) wait_cycles(8);
  end
  if (!data[1]) begin
    tb_log::error("STATUS.init_done never set");
    finish_test();
  end
  foreach (master[p]) begin
    if (master[p].first_ready >= 0 && master[p].first_ready <= not_done_at)
      tb_log::error($sformatf(
                    "port %0d: ready high in cycle %0d, before init was done (%0d)",
                    p,
                    master[p].first_ready,
                    not_done_at
                    ));
  end
  tb_log::info($sformatf("init done, STATUS %h", data));
endtask

task automatic start(tb_dram_cfg_t cfg, tb_ctrl_t settings);
  set_config(cfg, settings);
  u_phy.set_verbose($test$plusargs("VERBOSE"));
  reset_dut();
  wait_cycles(2);
  program_and_init(cfg, settings);
endtask

// =============================================================================
// Transactions
// =============================================================================

function automatic tb_axi_txn line_txn(bit write, bit [29:0] line, bit [511:0] data = '0,
                                       bit [63:0] strb = '1, bit [7:0] id = 8'h0);
  tb_axi_txn txn;
  txn       = new();
  txn.write = write;
  txn.id    = id;
  txn.addr  = {line, 6'h0};
  txn.len   = 2;
  txn.size  = 3'd5;
  txn.burst = BurstIncr;
  if (write) begin
    txn.wdata.push_back(data[255:0]);
    txn.wdata.push_back(data[511:256]);
    txn.wstrb.push_back(strb[31:0]);
    txn.wstrb.push_back(strb[63:32]);
  end
  return txn;
endfunction

function automatic tb_axi_txn burst_txn(bit write, bit [35:0] addr, int len, int size,
                                        tb_burst_e burst, bit partial = 1'b0);
  tb_axi_txn txn;
  bit [31:0] strobe;
  txn       = new();
  txn.write = write;
  txn.id    = 8'(rng.below(4));
  txn.addr  = addr;
  txn.len   = len;
  txn.size  = 3'(size);
  txn.burst = burst;
  txn.qos   = 4'(rng.below(16));
  if (write) begin
    for (int beat = 0; beat < len; beat++) begin
      txn.wdata.push_back(rng.bits256());
      strobe = txn.lane_mask(beat);
      if (partial) strobe &= 32'(rng.next());
      txn.wstrb.push_back(strobe);
    end
  end
  return txn;
endfunction

task automatic wait_txn(tb_axi_txn txn);
  while (!txn.done && !txn.dropped) @(posedge clk);
endtask

task automatic run_txn(int port, tb_axi_txn txn);
  master[port].submit(txn);
  wait_txn(txn);
endtask

task automatic wait_idle();
  while (busy()) @(posedge clk);
endtask

// Waits until the DFI has carried no command for a while
task automatic wait_quiet(int quiet = 200, int limit = 200000);
  longint last;
  int     still;
  int     waited;
  last   = -1;
  still  = 0;
  waited = 0;
  while (still < quiet && waited < limit) begin
    @(posedge clk);
    if (u_mon.command_total() == last) still++;
    else still = 0;
    last = u_mon.command_total();
    waited++;
  end
  if (still < quiet) tb_log::error("DFI never became quiet");
endtask

// =============================================================================
// Memory pools and backdoor
// =============================================================================

function automatic bit [29:0] random_page();
  longint unsigned capacity;
  capacity = map.capacity_lines();
  return 30'((rng.next() & 64'h7FFF_FFFF_FFFF_FFFF) % capacity) & ~30'h3F;
endfunction

function automatic void pick_pages(int count, ref bit [29:0] pages[$]);
  bit [29:0] page;
  bit        seen;
  while (pages.size() < count) begin
    page = random_page();
    seen = 1'b0;
    foreach (pages[i]) if (pages[i] == page) seen = 1'b1;
    if (!seen) pages.push_back(page);
  end
endfunction

// Same banks, another row, also under the bank hash
function automatic bit [29:0] next_row_page(bit [29:0] page);
  bit [29:0] step;
  step = 30'd16 << (map.two_ranks ? 12 : 11);
  return (longint'(page) + longint'(step) < map.capacity_lines()) ? page + step : page - step;
endfunction

task automatic fill_pages(bit [29:0] pages[$], int max_open = 8);
  tb_axi_txn txn;
  int        port;
  port = 0;
  foreach (pages[i]) begin
    for (int chunk = 0; chunk < 8; chunk++) begin
      txn = burst_txn(1'b1, {pages[i] + 30'(8 * chunk), 6'h0}, 16, 5, BurstIncr);
      while (master[port].outstanding() >= max_open) @(posedge clk);
      master[port].submit(txn);
      port = (port + 1) % NumPorts;
    end
  end
  wait_idle();
endtask

function automatic tb_line_t backdoor_read(bit [29:0] line);
  tb_daddr_t where;
  where = map.decode(line);
  return u_phy.read_line(where.rank, where.bg, where.ba, where.row, 8 * where.col);
endfunction

function automatic void backdoor_flip(bit [29:0] line, int beat, int bit_index);
  tb_daddr_t where;
  where = map.decode(line);
  u_phy.inject_bit_error(where.rank, where.bg, where.ba, where.row, 8 * where.col, beat, bit_index);
endfunction

// Polls the device until it holds the newest version of the line
task automatic wait_in_dram(bit [29:0] line, int limit = 20000);
  tb_version         version;
  bit        [575:0] expected;
  int                waited;
  version = model.newest(line);
  if (version == null) begin
    tb_log::error($sformatf("no known content for %s", map.text(line)));
    return;
  end
  expected = tb_ecc::encode_line(version.data, version.ue == 8'hFF);
  waited   = 0;
  while (576'(backdoor_read(
      line
  )) != expected && waited < limit) begin
    wait_cycles(8);
    waited += 8;
  end
  if (576'(backdoor_read(line)) != expected)
    tb_log::error(
        $sformatf(
        "device holds %h for %s, expected %h", backdoor_read(line), map.text(line), expected));
endtask

// =============================================================================
// Random traffic
// =============================================================================

task automatic run_random(bit [NumPorts-1:0] ports, int bursts, int max_open);
  int        left  [NumPorts];
  int        total;
  tb_axi_txn txn;
  foreach (left[p]) left[p] = ports[p] ? bursts : 0;
  total = ports == 0 ? 0 : 1;
  while (total > 0) begin
    total = 0;
    foreach (master[p]) begin
      if (left[p] > 0 && master[p].outstanding() < max_open) begin
        txn = traffic.make(p);
        if (txn != null) begin
          master[p].submit(txn);
          left[p]--;
        end
      end
      total += left[p];
    end
    @(posedge clk);
  end
  wait_idle();
endtask

task automatic random_pace(int max_gap, int min_ready);
  foreach (master[p]) master[p].set_pace(rng.range(0, max_gap), rng.range(min_ready, 100));
endtask

function automatic void seen_events(output longint seen[5]);
  seen[0] = u_mon.counts[CmdRd] + u_mon.counts[CmdRda];
  seen[1] = u_mon.counts[CmdWr] + u_mon.counts[CmdWra];
  seen[2] = u_mon.counts[CmdAct];
  seen[3] = u_mon.counts[CmdPre] + u_mon.counts[CmdPrea] + u_mon.counts[CmdRda] +
      u_mon.counts[CmdWra];
  seen[4] = u_mon.counts[CmdRef];
endfunction

// The first five counters must agree with the commands seen on the DFI since
// the last reset, auto-precharges counted as PRE. A refresh can come due
// while the counters are read, so each must lie between the DFI counts taken
// before and after the reads.
task automatic report_events();
  bit [31:0] count[8];
  longint first_seen[5];
  longint last_seen[5];
  string names[8] = '{"RD CAS", "WR CAS", "ACT", "PRE", "REF", "forward", "RMW read", "urgent CAS"};
  wait_quiet(100);
  seen_events(first_seen);
  for (int k = 0; k < 8; k++) read_event(tb_evt_e'(k), count[k]);
  wait_cycles(4);
  seen_events(last_seen);
  for (int k = 0; k < 8; k++) begin
    $display("RESULT EVT%0d %-10s %0d", k, names[k], count[k]);
    if (k < 5 && (count[k] < 32'(first_seen[k]) || count[k] > 32'(last_seen[k])))
      tb_log::error($sformatf("EVT%0d (%s) reads %0d, the DFI carried %0d to %0d", k, names[k],
                              count[k], first_seen[k], last_seen[k]));
  end
endtask

// =============================================================================
// Test selection
// =============================================================================

`include "tb_tests_basic.svh"
`include "tb_tests_order.svh"
`include "tb_tests_error.svh"
`include "tb_tests_perf.svh"
`include "tb_tests_maint.svh"
`include "tb_tests_policy.svh"
`include "tb_tests_alert.svh"
`include "tb_tests_feature.svh"
`include "tb_tests_fix.svh"
`include "tb_tests_ids.svh"
`include "tb_tests_recovery.svh"
`include "tb_tests_deadline.svh"
`include "tb_tests_corner.svh"
`include "tb_tests_urgent_check.svh"
`include "tb_tests_race.svh"
`include "tb_tests_lost_rank.svh"
`include "tb_tests_alert_refresh.svh"
`include "tb_tests_sr_pull.svh"
`include "tb_tests_pull_worst.svh"
`include "tb_tests_sr_credit.svh"
`include "tb_tests_bound_load.svh"
`include "tb_tests_urgent_rob_hold.svh"
`include "tb_tests_lend_hold.svh"
`include "tb_tests_urgent_defer.svh"
`include "tb_tests_urgent_pass.svh"
`include "tb_tests_scrub_ce_once.svh"
`include "tb_tests_update.svh"
`include "tb_tests_bound_mix.svh"
`include "tb_tests_aged_grant.svh"
`include "tb_tests_admit.svh"
`include "tb_tests_urgent_mix.svh"
`include "tb_tests_urgent_lent_late.svh"

task automatic run_test(string name);
  case (name)
    "smoke":          test_smoke();
    "idle_latency":   test_idle_latency();
    "rand_1port":     test_random(4'b0001, 1000);
    "rand_4port":     test_random(4'b1111, 500);
    "bursts":         test_bursts();
    "same_line_race": test_same_line_race();
    "r1_chain":       test_r1_chain();
    "r4_fwd_stream":  test_r4_fwd_stream();
    "r5_retire":      test_r5_retire();
    "reset_mid":      test_reset_mid();
    "tccd_l_3200":    test_tccd_l(1'b0);
    "tccd_l_1600":    test_tccd_l(1'b1);
    "ecc_ce":         test_ecc_ce();
    "ecc_ue":         test_ecc_ue();
    "seq_bw":         test_seq_bw();
    "urgent_bound":   test_urgent_bound();
    "rand_bw":        test_rand_bw();
    "tb_selfcheck":   test_tb_selfcheck();
    "refresh":            test_refresh(1);
    "refresh_2x":         test_refresh(2);
    "refresh_4x":         test_refresh(4);
    "refresh_idle":       test_refresh_idle();
    "zq":                 test_zq();
    "powerdown":          test_powerdown();
    "selfrefresh":        test_selfrefresh();
    "selfref_queued":     test_selfref_queued();
    "scrub":              test_scrub();
    "scrub_ue_then_read": test_scrub_ue_then_read();
    "refresh_urgent":     test_refresh_urgent();
    "same_id_order":      test_same_id_order();
    "urgent_chain":       test_urgent_chain();
    "scrub_race":         test_scrub_race();
    "maint_race_pd":      test_maint_race_pd();
    "maint_race_sr":      test_maint_race_sr();
    "maint_race_ref":     test_maint_race_ref();
    "maint_race_alert":   test_maint_race_alert();
    "page_closed":        test_page_closed();
    "page_open":          test_page_open();
    "page_timer":         test_page_timer();
    "rank_run":           test_rank_run();
    "watermarks":         test_watermarks();
    "alert_basic":        test_alert_basic();
    "alert_32banks":      test_alert_32banks();
    "alert_1600":         test_alert_1600();
    "alert_twice":        test_alert_twice();
    "alert_fatal":        test_alert_fatal();
    "alert_reopen_row":   test_alert_reopen("row");
    "alert_reopen_act":   test_alert_reopen("act");
    "alert_reopen_2banks": test_alert_reopen("2banks");
    "regulators":         test_regulators();
    "runtime_mrs":        test_runtime_mrs();
    "ctrlupd":            test_ctrlupd();
    "irq_counters":       test_irq_counters();
    "dfi_lp":             test_dfi_lp();
    "urgent_qos":         test_urgent_qos();
    "alert_war":          test_alert_war();
    "alert_sre":          test_alert_sre();
    "urgent_stream":      test_urgent_stream();
    "ref_off_init":       test_ref_off_init();
    "scrub_ce_count":     test_scrub_ce_count();
    "sr_exit_2x":         test_sr_exit(2);
    "sr_exit_4x":         test_sr_exit(4);
    "mrs_channel":        test_mrs_channel();
    "s6_other_id":        test_s6_other_id();
    "s6_same_id":         test_s6_same_id();
    "rand_ids":           test_rand_ids();
    "urgent_bound_qos":   test_urgent_bound_qos();
    "rob_full_urgent":    test_rob_full_urgent();
    "lend_chain":         test_lend_chain();
    "reset_mid_ids":      test_reset_mid_ids();
    "alert_mid_ids":      test_alert_mid_ids();
    "alert_ref_1x":       test_alert_refresh(1);
    "alert_ref_2x":       test_alert_refresh(2);
    "alert_window_min":   test_alert_window("min");
    "alert_window_mid":   test_alert_window("mid");
    "alert_window_max":   test_alert_window("max");
    "alert_mr5_rank":     test_alert_mr5_rank();
    "alert_urgent":       test_alert_urgent();
    "ref_replay_sre_2x":  test_ref_replay_sre(2);
    "ref_replay_sre_4x":  test_ref_replay_sre(4);
    "alert_sre_2x":       test_alert_sre_2x();
    "sr_reenter_2x":      test_sr_reenter_2x();
    "regulated_bound":    test_regulated_bound();
    "idle_drain":         test_idle_drain();
    "alert_ref_sre_2x":   test_alert_ref_sre(2);
    "alert_ref_sre_4x":   test_alert_ref_sre(4);
    "urgent_promote":     test_urgent_promote();
    "urgent_write_tie":   test_urgent_write_tie();
    "reset_in_recovery":  test_reset_in_recovery();
    "urgent_preempt_row":     test_urgent_preempt_row();
    "urgent_preempt_group":   test_urgent_preempt_group();
    "urgent_preempt_aged":    test_urgent_preempt_aged();
    "urgent_preempt_refresh": test_urgent_preempt_refresh();
    "urgent_preempt_load":    test_urgent_preempt_load();
    "lost_sre_2x":            test_lost_sre(2, 1'b0);
    "lost_sre_4x":            test_lost_sre(4, 1'b0);
    "lost_sre_mixed_2x":      test_lost_sre(2, 1'b1);
    "lost_sre_mixed_4x":      test_lost_sre(4, 1'b1);
    "lost_sre_odd_2x":        test_lost_sre_odd(2);
    "lost_sre_odd_4x":        test_lost_sre_odd(4);
    "lost_ref_blocked_2x":    test_lost_ref_blocked(2);
    "lost_ref_blocked_4x":    test_lost_ref_blocked(4);
    "lost_sre_worst_2x":      test_lost_sre_worst(2);
    "lost_sre_worst_4x":      test_lost_sre_worst(4);
    "sr_short_wakes_1x":      test_sr_short_wakes(1);
    "sr_short_wakes_2x":      test_sr_short_wakes(2);
    "lost_sre_rank1_2x":         test_lost_sre_rank1(2);
    "lost_sre_rank1_4x":         test_lost_sre_rank1(4);
    "lost_ref_blocked_rank1_2x": test_lost_ref_blocked_rank1(2);
    "lost_ref_blocked_rank1_4x": test_lost_ref_blocked_rank1(4);
    "lost_sre_worst_rank1_2x":   test_lost_sre_worst_rank1(2);
    "lost_sre_worst_rank1_4x":   test_lost_sre_worst_rank1(4);
    "lost_sre_both_2x":          test_lost_sre_both(2);
    "lost_sre_both_4x":          test_lost_sre_both(4);
    "alert_ref_twice_1x":     test_alert_ref_twice(1);
    "alert_ref_twice_2x":     test_alert_ref_twice(2);
    "alert_ref_no_sr_1x":     test_alert_ref_no_sr(1);
    "alert_ref_no_sr_2x":     test_alert_ref_no_sr(2);
    "alert_ref_storm_1x":     test_alert_ref_storm(1);
    "alert_ref_storm_4x":     test_alert_ref_storm(4);
    "ref_enable_locked":      test_ref_enable_locked();
    "sr_pull_credit":         test_sr_pull_credit();
    "mrs_mr3_refresh_2x":     test_mrs_mr3_refresh(2);
    "mrs_mr3_refresh_4x":     test_mrs_mr3_refresh(4);
    "alert_ref_pull_worst_1x": test_alert_ref_pull_worst(1);
    "alert_ref_pull_worst_2x": test_alert_ref_pull_worst(2);
    "alert_ref_pull_worst_4x": test_alert_ref_pull_worst(4);
    "sr_credit_kept_1x":      test_sr_credit_kept(1);
    "sr_credit_kept_2x":      test_sr_credit_kept(2);
    "sr_credit_kept_4x":      test_sr_credit_kept(4);
    "lost_sre_credit_2x":     test_lost_sre_credit(2);
    "lost_sre_credit_4x":     test_lost_sre_credit(4);
    "alert_ref_budget_1x":    test_alert_ref_budget(1);
    "alert_ref_budget_4x":    test_alert_ref_budget(4);
    "write_bound_urgent":     test_write_bound_urgent();
    "read_bound_urgent":      test_read_bound_urgent();
    "aged_grant":             test_aged_grant();
    "scrub_rate_load":        test_scrub_rate_load();
    "urgent_rob_hold":        test_urgent_rob_hold();
    "lend_rob_long":          test_lend_rob("lend_rob_long", 1'b0, 1);
    "lend_rob_long_ilo":      test_lend_rob("lend_rob_long_ilo", 1'b1, 1);
    "lend_rob_two":           test_lend_rob("lend_rob_two", 1'b0, 2);
    "lend_bursts_full":       test_lend_bursts_full();
    "lend_split_order":       test_lend_split_order();
    "lend_queue_full":        test_lend_queue_full();
    "urgent_defer":           test_urgent_defer("urgent_defer", 1'b0, 1);
    "urgent_defer_ilo":       test_urgent_defer("urgent_defer_ilo", 1'b1, 1);
    "urgent_defer_two":       test_urgent_defer("urgent_defer_two", 1'b0, 2);
    "urgent_defer_narrow":    test_urgent_defer("urgent_defer_narrow", 1'b0, 1, 1'b1);
    "urgent_pass_parked":     test_urgent_pass_parked();
    "scrub_ce_once":          test_scrub_ce_once(1'b1);
    "scrub_ce_once_close":    test_scrub_ce_once(1'b0);
    "upd_phy_hold":           test_upd_phy_hold();
    "upd_phy_longest":        test_upd_phy_longest();
    "upd_ctrl_hold":          test_upd_ctrl_hold();
    "rand_updates":           test_rand_updates();
    "status_quiesced":        test_status_quiesced();
    "bound_mix_rand":         test_bound_mix_rand();
    "bound_mix_backlog":      test_bound_mix_backlog(1'b0);
    "bound_mix_backlog_2r":   test_bound_mix_backlog(1'b1);
    "bound_mix_writes":       test_bound_mix_writes();
    "admit_at_limit":         test_admit_at_limit();
    "admit_lend_pairs":       test_admit_lend_pairs();
    "admit_rand":             test_admit_rand();
    "urgent_mix":             test_urgent_mix();
    "urgent_lent_late":       test_urgent_lent_late();
    default:          tb_log::error($sformatf("unknown test %s", name));
  endcase
endtask
