// =============================================================================
// tb_tests_deadline.svh : refresh, self-refresh and regulator deadline tests
// =============================================================================

// =============================================================================
// alert_sre_2x
// =============================================================================

// Self-refresh is enabled while the REF2x count is odd, and the SRE that
// follows is corrupted, so the device ignores it while the controller must
// assume it may have entered self-refresh. The SRE must come at an even
// count, so neither a device that ignored it nor one that executed it owes
// extra REF2x after the recovery.
task automatic test_alert_sre_2x();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  bit           [29:0] pages    [$];
  bit           [29:0] line;
  longint              sre_seen;
  longint              refs_before;
  longint              ref_seen;
  longint              ref_last;
  longint              sample;
  longint              settle;
  int                  count_at_sre;
  int                  count_at_enable;
  int                  extras;
  int                  odd_rounds;
  int                  rounds;
  int                  waited;
  int                  interval;

  max_cycles = 600_000;
  cfg        = maint_cfg(2, 3120, 1'b0);
  start(cfg, ctrl_defaults());
  interval = cfg.refi / 2 / 4;
  pick_pages(2, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  traffic.write_pct = 50;
  alert_falls.delete();
  watch_begin();

  odd_rounds = 0;
  rounds     = 0;
  while (odd_rounds < 2 && rounds < 8) begin
    random_pace(10, 70);
    run_random_for(4'b1111, rng.range(200, 2 * interval), 6);

    // Pull-in settled and the REF count odd
    settle   = 2 * model.rfc_cycles + 50;
    ref_seen = u_mon.counts[CmdRef];
    ref_last = longint'(tb_log::cycle);
    waited   = 0;
    while (waited < 40 * interval) begin
      if (u_mon.counts[CmdRef] != ref_seen) begin
        ref_seen = u_mon.counts[CmdRef];
        ref_last = longint'(tb_log::cycle);
      end
      if (longint'(tb_log::cycle) - ref_last > settle && u_phy.rank[0].fgr_refs % 2 == 1) break;
      @(posedge clk);
      waited++;
    end

    // Corrupted SRE
    count_at_enable = u_phy.rank[0].fgr_refs;
    u_phy.corrupt_parity_next(CmdSre, 0);
    sre_seen = u_mon.counts[CmdSre];
    set_power(16'hFFFF, 64, 1'b0, 1'b1);
    waited = 0;
    while (u_mon.counts[CmdSre] == sre_seen && waited < 20000) begin
      @(negedge clk);
      #1;
      waited++;
    end
    if (u_mon.counts[CmdSre] == sre_seen) begin
      tb_log::error($sformatf("round %0d: no SRE within %0d cycles", rounds, waited));
      break;
    end
    count_at_sre = u_phy.rank[0].fgr_refs;
    refs_before  = u_mon.counts[CmdRef];

    // Self-refresh is disabled before the recovery ends, so no later SRE
    // and no pull-in can add REF commands to the count below
    set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
    wait_alert(rounds + 1, 4000, sample);
    if (sample < 0) break;
    wait_alert_count(rounds + 1);

    // The extras follow the recovery, tRFC apart
    wait_cycles(2 * model.rfc_cycles + cfg.xs / 4 + 100);
    extras = int'(u_mon.counts[CmdRef] - refs_before);
    $display("MEASURE round %0d: enabled at %0d REF2x, SRE after %0d, %0d REF within tXS + 2 tRFC of the recovery",
             rounds, count_at_enable, count_at_sre, extras);
    if (count_at_enable % 2 == 1) odd_rounds++;
    if (count_at_sre % 2 == 1)
      tb_log::error($sformatf("round %0d: SRE after an odd count of %0d REF2x", rounds, count_at_sre));
    rounds++;

    // Data still reads back after the recovery
    line = pages[rng.below(2)] + 30'(rng.below(64));
    run_txn(3, line_txn(1'b0, line, '0, '1, 8'h3));
  end

  if (odd_rounds == 0) tb_log::error("self-refresh was never enabled at an odd count of REF2x");
  wait_cycles(2 * interval);
  check_refresh_totals();
  check_alert_end(rounds, rounds);
  $display("MEASURE %0d corrupted SRE, %0d enabled at an odd REF2x count, %0d extra REF owed at the end",
           rounds, odd_rounds, u_phy.extra_refresh_owed(0));
  if (u_phy.owing_entries(0) != 0)
    tb_log::error($sformatf("%0d SRE owed extra REF2x", u_phy.owing_entries(0)));
  if (u_phy.extra_refresh_owed(0) != 0)
    tb_log::error($sformatf("%0d extra REF still owed", u_phy.extra_refresh_owed(0)));
endtask

// =============================================================================
// sr_reenter_2x
// =============================================================================

// Without pull-in a rank leaves self-refresh with no refresh owed and can
// enter it again before its first REF falls due. Each sleep is followed by a
// short wake, so the next SRE comes well inside one refresh interval of the
// SRX. Every SRE must come at an even count of REF2x, so no SRX owes extras
// and the device model never sees an SRE while extras are owed.
task automatic test_sr_reenter_2x();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages     [$];
  bit           [29:0] line;
  longint              srx_at;
  longint              sre_seen;
  longint              gap;
  longint              gap_max;
  int                  quick;
  int                  round;
  int                  waited;
  int                  interval;

  max_cycles       = 800_000;
  cfg              = maint_cfg(2, 12480, 1'b0);
  settings         = ctrl_defaults();
  settings.pull_in = 0;
  start(cfg, settings);
  interval = cfg.refi / 2 / 4;
  pick_pages(2, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  traffic.write_pct = 50;
  set_power(16'hFFFF, 100, 1'b0, 1'b1);
  watch_begin();

  quick   = 0;
  round   = 0;
  gap_max = 0;
  while (quick < 3 && round < 30) begin
    // Awake for a random number of intervals, then asleep
    random_pace(10, 80);
    run_random_for(4'b1111, rng.range(interval / 2, 3 * interval), 6);
    wait_sleep(2'b01, 4 * interval, waited);
    if (waited < 0) tb_log::error($sformatf("round %0d: the rank never reported sleep", round));
    wait_cycles(rng.range(50, 500));
    round++;

    // One read wakes the rank, and it sleeps again soon after
    sre_seen = u_mon.counts[CmdSre];
    line     = pages[rng.below(2)] + 30'(rng.below(64));
    run_txn(3, line_txn(1'b0, line, '0, '1, 8'h3));
    srx_at = watch_times[0][CmdSrx].size() != 0 ? watch_times[0][CmdSrx][$] : -1;
    waited = 0;
    while (u_mon.counts[CmdSre] == sre_seen && waited < 4 * interval) begin
      @(posedge clk);
      waited++;
    end
    gap = longint'(tb_log::cycle) - srx_at;
    if (gap > gap_max) gap_max = gap;
    if (srx_at < 0 || gap >= interval)
      tb_log::error($sformatf(
                    "round %0d: SRE %0d cycles after SRX, not inside one interval of %0d",
                    round,
                    gap,
                    interval
                    ));
    quick++;
    wait_cycles(rng.range(50, 500));
  end

  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  run_random_for(4'b1111, 300, 6);
  wait_cycles(2 * interval);
  $display("MEASURE %0d SRE, %0d owed extras, %0d re-entered at most %0d cycles after SRX (interval %0d)",
           u_phy.cmd_count(0, CmdSre), u_phy.owing_entries(0), quick, gap_max, interval);
  if (quick == 0) tb_log::error("no SRE came soon after an SRX");
  if (u_phy.owing_entries(0) != 0)
    tb_log::error($sformatf("%0d SRE after an odd count of REF2x", u_phy.owing_entries(0)));
  if (u_phy.extra_refresh_owed(0) != 0)
    tb_log::error($sformatf("%0d extra REF still owed after the last SRX",
                            u_phy.extra_refresh_owed(0)));
  check_refresh_totals();
endtask

// =============================================================================
// regulated_bound
// =============================================================================

// Port 0 runs four-line reads and two-line writes at rate 1, with more lines
// open than its bucket passes in a class bound, and port 1 one-line reads of
// one ID at rate 3. The model adds the regulator term of each request.
task automatic test_regulated_bound();
  /*verilator no_inline_task*/
  tb_ctrl_t      settings;
  tb_regulator_t setting     [NumPorts];
  tb_axi_txn     txn;
  tb_axi_txn     sent        [$];
  int            next        [NumPorts];
  int            cycles;
  longint        latency;
  longint        longest     [2];
  longint        class_bound [2];

  max_cycles            = 400_000;
  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  start(ddr4_3200(), settings);
  for (int p = 0; p < NumPorts; p++) for (int k = 0; k < 512; k++) preset_line(regulator_line(p, k));

  setting[0] = '{1, 4, 1'b1};
  setting[1] = '{3, 8, 1'b1};
  setting[2] = '{0, 0, 1'b0};
  setting[3] = '{0, 0, 1'b0};
  program_regulators(setting);

  // Reads from the low half of a region, writes to the high half
  foreach (next[p]) next[p] = 0;
  cycles = 20000;
  for (int cycle = 0; cycle < cycles; cycle++) begin
    if (master[0].outstanding() < 8) begin
      if (rng.below(3) == 0) begin
        txn = burst_txn(1'b1, {regulator_line(0, 256 + 2 * rng.below(128)), 6'h0}, 4, 5, BurstIncr);
        txn.qos = '0;
      end else begin
        txn = burst_txn(1'b0, {regulator_line(0, 4 * rng.below(64)), 6'h0}, 8, 5, BurstIncr);
        txn.qos = '0;
      end
      txn.build_segments();
      if (!model.write_blocked(txn)) begin
        master[0].submit(txn);
        sent.push_back(txn);
      end
    end
    if (master[1].outstanding() < 32) begin
      txn = line_txn(1'b0, regulator_line(1, next[1] % 256), '0, '1, 8'h1);
      master[1].submit(txn);
      sent.push_back(txn);
      next[1]++;
    end
    if (master[2].outstanding() < 8 && rng.below(4) == 0) begin
      txn = line_txn(1'b1, regulator_line(2, 256 + rng.below(256)), rng.bits512(), '1, 8'h2);
      txn.build_segments();
      if (!model.write_blocked(txn)) master[2].submit(txn);
    end
    @(posedge clk);
  end
  wait_idle();

  // Longest reads of the regulated ports, from entry, against the bound without the term
  longest[0]     = 0;
  longest[1]     = 0;
  class_bound[0] = settings.age_read + 1024 + 2 * 4;
  class_bound[1] = settings.age_read + 1024 + 2;
  foreach (sent[i]) begin
    if (sent[i].write || sent[i].port > 1) continue;
    latency = sent[i].t_done - sent[i].t_entry;
    if (latency > longest[sent[i].port]) longest[sent[i].port] = latency;
  end
  for (int p = 0; p < 2; p++)
    $display("MEASURE regulated port %0d: rate %0d, longest read %0d cycles, class bound without the regulator term %0d",
             p, setting[p].rate, longest[p], class_bound[p]);
  if (longest[0] <= class_bound[0])
    tb_log::error("port 0: no read waited past its class bound, so the regulator term went unused");
endtask

// =============================================================================
// idle_drain
// =============================================================================

// A few writes to one bank and no reads: normal writes to one row, an older
// normal write to another row, and an urgent write of that line behind it.
// Every write must reach the device within the bound below, and power-down
// must follow on its idle timer.
task automatic test_idle_drain();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  bit           [29:0] lines    [$];
  bit           [29:0] other;
  tb_axi_txn           hits     [$];
  tb_axi_txn           older;
  tb_axi_txn           urgent;
  longint              queued_at;
  longint              drained_at;
  longint              pde_at;
  int                  pde_before;
  int                  pd_idle;
  int                  bound;
  int                  waited;

  cfg                     = maint_cfg(1, 12480, 1'b0);
  settings                = ctrl_defaults();
  settings.page_policy0   = 0;
  settings.urgent_port    = 1;
  settings.urgent_port_en = 1;
  start(cfg, settings);
  pick_pages(1, pages);
  other = next_row_page(pages[0]);
  pages.push_back(other);
  fill_pages(pages);
  wait_quiet(200);

  pd_idle = 64;
  set_power(pd_idle, 16'hFFFF, 1'b1, 1'b0);

  // The drain bound covers the RMW reads and writes of the open row, write
  // recovery, the PRE and ACT of the other row with its two writes, one REF
  // and one 64-cycle mode change
  bound = (cfg.rcd + cfg.cl + cfg.cwl + cfg.wr + cfg.rp + cfg.rcd + cfg.cwl + 8 + 3) / 4 +
          2 * 10 + model.rfc_cycles + 64;

  // Four partial and four full writes to one row of the bank
  for (int k = 0; k < 8; k++) begin
    lines.push_back(pages[0] + 30'(4 * k));
    hits.push_back(line_txn(1'b1, lines[k], rng.bits512(), (k < 4) ? partial_strobes() : '1,
                            8'(k % 2)));
    master[(k % 2) ? 3 : 0].submit(hits[k]);
  end

  // An older normal write to another row, then the urgent write of that line
  wait_txn(hits[0]);
  older = line_txn(1'b1, other, rng.bits512(), '1, 8'h0);
  run_txn(2, older);
  urgent = line_txn(1'b1, other, rng.bits512(), '1, 8'h0);
  lines.push_back(other);
  pde_before = u_phy.cmd_count(0, CmdPde);
  run_txn(1, urgent);
  foreach (hits[k]) wait_txn(hits[k]);
  queued_at = longint'(tb_log::cycle);

  foreach (lines[k]) wait_in_dram(lines[k], bound + 8);
  drained_at = longint'(tb_log::cycle);
  $display("MEASURE %0d writes on the device %0d cycles after the last B (bound %0d)",
           lines.size() + 1, drained_at - queued_at, bound);
  if (drained_at - queued_at > longint'(bound))
    tb_log::error($sformatf("writes reached the device %0d cycles after the last B, bound %0d",
                            drained_at - queued_at, bound));

  // PDE after the idle time, write recovery and PREA
  waited = 0;
  while (u_phy.cmd_count(0, CmdPde) == pde_before && waited < bound + pd_idle + 64) begin
    @(posedge clk);
    waited++;
  end
  pde_at = longint'(tb_log::cycle);
  if (u_phy.cmd_count(0, CmdPde) == pde_before) begin
    tb_log::error($sformatf("no PDE within %0d cycles of the last write", waited));
  end else begin
    $display("MEASURE PDE %0d cycles after the writes drained (PWR.pd_idle %0d)",
             pde_at - drained_at, pd_idle);
    if (pde_at - queued_at > longint'(bound + pd_idle + 32))
      tb_log::error($sformatf("PDE %0d cycles after the last B, limit %0d", pde_at - queued_at,
                              bound + pd_idle + 32));
  end
endtask

// =============================================================================
// Lost SRE, common steps
// =============================================================================

int lost_window = 12;
int lost_sre_count;

// Background traffic to the pages of one rank only
task automatic rank_traffic_on(bit [29:0] pages[$], int rank);
  tb_daddr_t where;
  traffic.pages.delete();
  foreach (pages[i]) begin
    where = map.decode(pages[i]);
    if (where.rank == rank) traffic.add_page(pages[i]);
  end
  foreach (master[p]) master[p].set_pace(0, 100);
  alert_traffic_on = 1'b1;
  fork
    alert_random_traffic(4'b1111, 8);
  join_none
endtask

task automatic pool_all(bit [29:0] pages[$]);
  traffic.pages.delete();
  foreach (pages[i]) traffic.add_page(pages[i]);
endtask

// Cycle of the last command of a kind to a rank in the DFI log
function automatic longint last_logged(int rank, tb_cmd_e kind);
  for (int i = u_mon.log_cmds.size() - 1; i >= 0; i--)
    if (u_mon.log_cmds[i].cmd.kind == kind && u_mon.log_cmds[i].cmd.rank == rank)
      return u_mon.log_cmds[i].cycle;
  return -1;
endfunction

// Last CKE rise of a rank as the device took it, SRX or PDX
function automatic longint last_wake(int rank);
  longint srx;
  longint pdx;
  srx = watch_times[rank][CmdSrx].size() != 0 ? watch_times[rank][CmdSrx][$] : -1;
  pdx = watch_times[rank][CmdPdx].size() != 0 ? watch_times[rank][CmdPdx][$] : -1;
  return srx > pdx ? srx : pdx;
endfunction

// REF commands the device took since its last CKE rise
function automatic int refs_since_wake(int rank);
  longint from;
  int     refs;
  from = last_wake(rank);
  refs = 0;
  foreach (watch_times[rank][CmdRef][i]) if (watch_times[rank][CmdRef][i] > from) refs++;
  return refs;
endfunction

// Device lead over its own interval grid, as the device model counts it
function automatic longint device_lead(int rank);
  return refresh_position(rank) - elapsed_intervals(rank);
endfunction

// Rank 0 takes an SRE that an alert makes lost. With keep clear the SRE
// itself carries the parity error, so the device ignores it. With keep set
// the error is on a command to rank 1 two or three cycles later, so the
// device executes the SRE. Self-refresh stays enabled after the alert when
// stay is set. With none_ok set, no SRE within the limit is no error.
task automatic lose_sre(bit keep, bit stay, ref int alerts, output longint sre_cycle,
                        output bit lost, output bit executed, input int limit = 40000,
                        input bit none_ok = 1'b0);
  longint sample;
  longint sre_seen;
  int     taken;
  int     waited;

  lost      = 1'b0;
  executed  = 1'b0;
  sre_cycle = -1;
  sre_seen  = u_mon.counts[CmdSre];
  taken     = u_phy.cmd_count(0, CmdSre);
  if (!keep) u_phy.corrupt_parity_next(CmdSre, 0);
  set_power(16'hFFFF, 32, 1'b0, 1'b1);
  waited = 0;
  while (u_mon.counts[CmdSre] == sre_seen && waited < limit) begin
    @(negedge clk);
    #1;
    waited++;
  end
  if (u_mon.counts[CmdSre] == sre_seen) begin
    if (!keep) void'(u_phy.model.corrupt_queue.pop_back());
    set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
    if (!none_ok) tb_log::error($sformatf("no SRE within %0d cycles", waited));
    return;
  end
  sre_cycle      = last_logged(0, CmdSre);
  lost_sre_count = u_phy.rank[0].fgr_refs;
  if (keep) u_phy.corrupt_parity_from(CmdAny, 4 * sre_cycle + 4 * rng.range(2, 3));

  wait_alert(alerts + 1, 4000, sample);
  if (sample < 0) return;
  alerts++;
  if (!stay) set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  wait_alert_count(alerts);
  lost     = sre_cycle >= sample + 2 - lost_window && sre_cycle <= sample + 2;
  executed = u_phy.cmd_count(0, CmdSre) != taken;
  $display("RESULT SRE in cycle S - %0d of alert %0d, %s, %s by the device, REF count %0d at the SRE",
           sample - sre_cycle, alerts, lost ? "lost" : "outside the window",
           executed ? "executed" : "ignored", lost_sre_count);
endtask

// The next REF of rank 0 is followed two or three cycles later by a command
// to rank 1 with a parity error, so rank 0 executes the REF and recovery
// sends it again. Rank 1 must be busy.
task automatic lose_ref(int limit, ref int alerts, output bit lost);
  longint ref_cycle;
  longint sample;
  int     waited;
  lost      = 1'b0;
  ref_cycle = last_logged(0, CmdRef);
  waited    = 0;
  while (last_logged(0, CmdRef) == ref_cycle && waited < limit) begin
    @(negedge clk);
    #1;
    waited++;
  end
  if (last_logged(0, CmdRef) == ref_cycle) begin
    tb_log::error($sformatf("no REF to rank 0 within %0d cycles", waited));
    return;
  end
  ref_cycle = last_logged(0, CmdRef);
  u_phy.corrupt_parity_from(CmdAny, 4 * ref_cycle + 4 * rng.range(2, 3));
  wait_alert(alerts + 1, 4000, sample);
  if (sample < 0) return;
  alerts++;
  wait_alert_count(alerts);
  wait_cycles(model.rfc_cycles + 64);
  lost = ref_cycle >= sample + 2 - lost_window && ref_cycle <= sample + 2;
  $display("RESULT REF of rank 0 in cycle S - %0d of alert %0d, %s, device count %0d, rank 0 leads its grid by %0d REF",
           sample - ref_cycle, alerts, lost ? "lost" : "outside the window",
           u_phy.rank[0].fgr_refs, device_lead(0));
endtask

// Rank 0 reaches self-refresh, sleeps and wakes. The device model fails extras
// still owed one interval after the SRX.
task automatic sleep_and_wake(int mode, int interval, output bit owes, output int counted);
  int waited;
  int srx_seen;
  set_power(16'hFFFF, 32, 1'b0, 1'b1);
  wait_sleep(2'b01, 8 * interval, waited);
  if (waited < 0) tb_log::error("rank 0 never reported sleep");
  owes    = u_phy.rank[0].sre_owes;
  counted = u_phy.rank[0].fgr_refs;
  wait_cycles(rng.range(100, 600));
  srx_seen = u_phy.cmd_count(0, CmdSrx);
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  waited = 0;
  while (u_phy.cmd_count(0, CmdSrx) == srx_seen && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(dram_cfg.xs / 4 + mode * model.rfc_cycles + interval + 32);
  if (u_phy.extra_refresh_owed(0) != 0)
    tb_log::error($sformatf("%0d extra REF still owed one interval after SRX",
                            u_phy.extra_refresh_owed(0)));
endtask

// =============================================================================
// lost_sre_2x, lost_sre_4x, lost_sre_mixed_2x, lost_sre_mixed_4x
// =============================================================================

// Rank 0 loses three or four SREs in a row, after pulling in its full credit.
// With one rank the device ignores every SRE. With two ranks it executes or
// ignores them in turn, or executes all of them under +SRE_EXECUTED. Data
// traffic runs between the entries, and the device model checks the
// postponed and pulled-in refreshes of its own count throughout.
task automatic test_lost_sre(int mode, bit two_ranks);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  bit           [29:0] lines    [$];
  longint              sre_cycle;
  int                  alerts;
  int                  rounds;
  int                  run;
  int                  best;
  int                  target;
  int                  kept;
  int                  ignored;
  int                  interval;
  int                  counted;
  bit                  all_kept;
  bit                  flip;
  bit                  keep;
  bit                  lost;
  bit                  executed;
  bit                  owes;

  max_cycles = 3_000_000;
  cfg        = maint_cfg(mode, 12480, two_ranks);
  settings   = ctrl_defaults();
  alert_start_window(cfg, settings, lost_window);
  interval = cfg.refi / mode / 4;
  pick_rank_pages(3, pages);
  page_lines(pages, lines);
  fill_pages(pages);
  traffic.write_pct = 50;
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  watch_begin();

  all_kept = two_ranks && $test$plusargs("SRE_EXECUTED");
  flip     = rng.chance(50);
  target   = 3 + rng.below(2);
  alerts   = 0;
  rounds   = 0;
  run      = 0;
  best     = 0;
  kept     = 0;
  ignored  = 0;
  while (best < target && rounds < 16) begin
    rounds++;

    // Traffic on every rank, then rank 0 idle with its full pull-in
    if (run == 0 || rng.chance(50)) begin
      pool_all(pages);
      random_pace(10, 70);
      run_random_for(4'b1111, rng.range(200, 2 * interval), 6);
    end
    if (run == 0) wait_ref_settled(0, model.rfc_cycles + 32, 4 * interval);
    $display("RESULT round %0d: rank 0 leads its grid by %0d REF before the SRE", rounds,
             device_lead(0));

    // Lost SRE, rank 1 busy when there is one. Before an executed SRE at a
    // device count that owes no extras, one REF is replayed.
    keep = two_ranks && (all_kept || ((run % 2) == flip));
    if (two_ranks) rank_traffic_on(pages, 1);
    if (keep && u_phy.rank[0].fgr_refs % mode == 0) lose_ref(room_wait_intervals() * interval, alerts, lost);
    lose_sre(keep, 1'b0, alerts, sre_cycle, lost, executed);
    if (two_ranks) alert_stop_traffic();
    if (sre_cycle < 0) break;
    if (executed != keep)
      tb_log::error($sformatf("round %0d: the device %s the SRE, expected %s", rounds,
                              executed ? "executed" : "ignored", keep ? "executed" : "ignored"));
    if (lost) begin
      run++;
      if (executed) kept++;
      else ignored++;
    end else begin
      run = 0;
    end
    if (run > best) best = run;

    // Recovery, the extras and the debt they paid
    wait_cycles(cfg.xs / 4 + (mode + 1) * model.rfc_cycles + 64);
    $display("RESULT round %0d: %0d lost in a row, rank 0 leads its grid by %0d REF after the recovery",
             rounds, run, device_lead(0));
  end

  // Rank 0 busy past the postpone limit, so its refresh is forced
  rank_traffic_on(pages, 0);
  wait_cycles((refresh_limit() + 4) * interval);
  alert_stop_traffic();
  $display("MEASURE rank 0 up to %0d REF behind its grid after the lost SREs (limit %0d)",
           watch_lag_max[0], refresh_limit());

  // One entry that reaches self-refresh
  if (two_ranks) rank_traffic_on(pages, 1);
  sleep_and_wake(mode, interval, owes, counted);
  if (two_ranks) alert_stop_traffic();

  pool_all(pages);
  random_pace(10, 70);
  run_random_for(4'b1111, 2 * interval, 6);
  wait_cycles(2 * interval);
  check_lines(lines);
  check_refresh_totals();
  check_alert_end(alerts, alerts);
  $display("MEASURE %0dx mode, %0d ranks: %0d alerts, %0d lost SRE in a row (target %0d), %0d executed and %0d ignored by the device",
           mode, 1 + two_ranks, alerts, best, target, kept, ignored);
  if (best < target)
    tb_log::error($sformatf("only %0d SRE lost in a row, %0d aimed at", best, target));
  if (two_ranks && kept == 0) tb_log::error("no lost SRE was executed by the device");
  if (!all_kept && ignored == 0) tb_log::error("no lost SRE was ignored by the device");
endtask

// =============================================================================
// lost_sre_odd_2x, lost_sre_odd_4x
// =============================================================================

// The device ignores an SRE at a REF count that owes extras in the mode. In
// every second round a REF of rank 0 executed by its device is lost to an
// alert from rank 1, which leaves the count in doubt, so the controller no
// longer holds its SRE for a whole count. Self-refresh stays enabled after
// the lost SRE, and the device model fails the extras that the next real
// entry owes and does not get.
task automatic test_lost_sre_odd(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  bit           [29:0] lines    [$];
  longint              sre_cycle;
  int                  alerts;
  int                  rounds;
  int                  aimed;
  int                  interval;
  int                  count_at_enable;
  int                  count_at_lost;
  int                  since_wake;
  int                  counted;
  int                  waited;
  bit                  lost;
  bit                  executed;
  bit                  owes;

  max_cycles = 3_000_000;
  cfg        = maint_cfg(mode, 12480, 1'b1);
  settings   = ctrl_defaults();
  alert_start_window(cfg, settings, lost_window);
  interval = cfg.refi / mode / 4;
  pick_rank_pages(3, pages);
  page_lines(pages, lines);
  fill_pages(pages);
  traffic.write_pct = 50;
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  watch_begin();

  alerts = 0;
  rounds = 0;
  aimed  = 0;
  while ((aimed < 2 || rounds < 2) && rounds < 8) begin
    rounds++;
    pool_all(pages);
    random_pace(10, 70);
    run_random_for(4'b1111, rng.range(100, interval), 6);

    // In every second round one lost REF. The ignored SRE then waits for a
    // device count that owes extras.
    rank_traffic_on(pages, 1);
    if (rounds % 2 == 0) begin
      counted = u_phy.cmd_count(0, CmdRef);
      lose_ref(room_wait_intervals() * interval, alerts, lost);

      // The lost REF is owed again, and the rank issues it at a later
      // interval tick. Waiting for it keeps it out of the entry, which would
      // otherwise take it just before its SRE.
      waited = 0;
      while (u_phy.cmd_count(0, CmdRef) < counted + 2 && waited < room_wait_intervals() * interval)
      begin
        @(posedge clk);
        waited++;
      end
    end
    wait_ref_settled(0, model.rfc_cycles + 32, 4 * interval);
    for (int step = 0; step < 2 * mode && u_phy.rank[0].fgr_refs % mode == 0; step++) begin
      counted = u_phy.cmd_count(0, CmdRef);
      waited  = 0;
      while (u_phy.cmd_count(0, CmdRef) == counted && waited < 2 * interval) begin
        @(posedge clk);
        waited++;
      end
      wait_ref_settled(0, model.rfc_cycles + 32, 4 * interval);
    end
    count_at_enable = u_phy.rank[0].fgr_refs;
    lose_sre(1'b0, 1'b1, alerts, sre_cycle, lost, executed);
    if (sre_cycle < 0) begin
      alert_stop_traffic();
      break;
    end
    count_at_lost = lost_sre_count;

    // Next entry, which the device executes
    wait_sleep(2'b01, 8 * interval, waited);
    if (waited < 0) tb_log::error($sformatf("round %0d: rank 0 never reported sleep", rounds));
    owes       = u_phy.rank[0].sre_owes;
    since_wake = refs_since_wake(0);
    $display("RESULT round %0d: SRE enabled at device count %0d, ignored at %0d, next SRE after %0d REF since the recovery at device count %0d, device owes extras %0d",
             rounds, count_at_enable, count_at_lost, since_wake, u_phy.rank[0].fgr_refs, owes);
    if (lost && !executed && count_at_lost % mode != 0 && owes) aimed++;

    // Wake, and the extras are due within one interval of the SRX
    sleep_and_wake(mode, interval, owes, counted);
    alert_stop_traffic();
  end

  pool_all(pages);
  run_random_for(4'b1111, 2 * interval, 6);
  wait_cycles(2 * interval);
  check_lines(lines);
  check_refresh_totals();
  check_alert_end(alerts, alerts);
  $display("MEASURE %0dx mode: %0d rounds, %0d ignored SRE at a count that owed extras, followed by an entry that owed them",
           mode, rounds, aimed);
  if (aimed == 0)
    tb_log::error("no ignored SRE at a count that owed extras was followed by an entry that owed them");
endtask

// =============================================================================
// lost_ref_blocked_2x, lost_ref_blocked_4x
// =============================================================================

// Rank 0 pulls in its full credit, and its device ignores a lost SRE, so it
// counts the extras of the recovery as pulled in. The REF commands of rank 0
// that follow, the extras first, are each followed two or three cycles later
// by a command to rank 1 with a parity error. The device has executed each
// such REF, and recovery sends it again while pull-in is blocked.
task automatic test_lost_ref_blocked(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  bit           [29:0] lines    [$];
  longint              sre_cycle;
  int                  doubles;
  int                  alerts;
  int                  rounds;
  int                  hits;
  int                  interval;
  int                  counted;
  int                  waited;
  bit                  lost;
  bit                  executed;
  bit                  owes;

  max_cycles = 3_000_000;
  cfg        = maint_cfg(mode, 12480, 1'b1);
  settings   = ctrl_defaults();
  alert_start_window(cfg, settings, lost_window);
  interval = cfg.refi / mode / 4;
  pick_rank_pages(3, pages);
  page_lines(pages, lines);
  fill_pages(pages);
  traffic.write_pct = 50;
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  watch_begin();

  alerts  = 0;
  doubles = 0;
  for (rounds = 1; rounds <= 2; rounds++) begin
    pool_all(pages);
    random_pace(10, 70);
    run_random_for(4'b1111, rng.range(200, 2 * interval), 6);
    rank_traffic_on(pages, 1);
    wait_ref_settled(0, model.rfc_cycles + 32, 4 * interval);
    $display("RESULT round %0d: rank 0 leads its grid by %0d REF before the SRE", rounds,
             device_lead(0));
    lose_sre(1'b0, 1'b0, alerts, sre_cycle, lost, executed);
    if (sre_cycle < 0 || !lost) begin
      tb_log::error($sformatf("round %0d: the SRE was not lost", rounds));
      alert_stop_traffic();
      break;
    end

    // The next REF commands of rank 0 lost to alerts from rank 1
    hits = 1 + rng.below(2);
    for (int k = 0; k < hits; k++) begin
      lose_ref((refresh_limit() + 4) * interval, alerts, lost);
      if (lost) doubles++;
    end
    wait_cycles(2 * interval);
    alert_stop_traffic();
  end

  rank_traffic_on(pages, 1);
  sleep_and_wake(mode, interval, owes, counted);
  alert_stop_traffic();
  pool_all(pages);
  run_random_for(4'b1111, 2 * interval, 6);
  wait_cycles(2 * interval);
  check_lines(lines);
  check_refresh_totals();
  check_alert_end(alerts, alerts);
  $display("MEASURE %0dx mode: %0d alerts, %0d REF of rank 0 in the window of an alert after a lost SRE",
           mode, alerts, doubles);
  if (doubles == 0) tb_log::error("no REF of rank 0 was lost while pull-in was blocked");
endtask

// =============================================================================
// lost_sre_worst_2x, lost_sre_worst_4x
// =============================================================================

// Largest spread of device counts that the design allows. Rank 0 pulls in
// its full credit and its device ignores a lost SRE. One REF is then
// executed and replayed, so the controller no longer knows the device count,
// and further SREs are lost, each executed or ignored at random, until the
// rank stays out of self-refresh for the postpone limit plus four idle
// intervals (at most 16 entries a run). An SRE that reaches self-refresh
// clears the count doubt, so the run starts again, up to eight runs. Rank 0
// is then busy as long, and reads are checked throughout.
task automatic test_lost_sre_worst(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages     [$];
  bit           [29:0] lines     [$];
  longint              sre_cycle;
  int                  alerts;
  int                  interval;
  int                  lost_count;
  int                  reached;
  int                  kept;
  int                  doubles;
  int                  runs;
  int                  run;
  bit                  replayed;
  bit                  settled;
  bit                  withheld;
  bit                  keep;
  bit                  lost;
  bit                  executed;

  max_cycles = 4_000_000;
  cfg        = maint_cfg(mode, 12480, 1'b1);
  settings   = ctrl_defaults();
  alert_start_window(cfg, settings, lost_window);
  interval = cfg.refi / mode / 4;
  pick_rank_pages(3, pages);
  page_lines(pages, lines);
  fill_pages(pages);
  traffic.write_pct = 50;
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  watch_begin();

  alerts     = 0;
  lost_count = 0;
  kept       = 0;
  doubles    = 0;
  reached    = 0;
  runs       = 0;
  withheld   = 1'b0;
  while (!withheld && runs < 8) begin
    runs++;

    // Full pull-in, the ignored SRE and one replayed REF
    pool_all(pages);
    random_pace(10, 70);
    run_random_for(4'b1111, rng.range(200, 2 * interval), 6);
    rank_traffic_on(pages, 1);
    wait_ref_settled(0, model.rfc_cycles + 32, 4 * interval);
    $display("RESULT run %0d: rank 0 leads its grid by %0d REF before the first SRE", runs,
             device_lead(0));
    lose_sre(1'b0, 1'b0, alerts, sre_cycle, lost, executed);
    if (sre_cycle < 0 || !lost || executed)
      tb_log::error($sformatf("run %0d: the first SRE was not lost and ignored", runs));
    if (lost) lost_count++;
    replayed = 1'b0;
    for (int k = 0; k < 4 && !replayed; k++) begin
      lose_ref((refresh_limit() + 4) * interval, alerts, lost);
      replayed = lost;
    end
    if (replayed) doubles++;

    // SREs lost until self-refresh is withheld. A settled self-refresh clears
    // the count doubt, so the extras stop and the run must start again.
    run     = 0;
    settled = 1'b0;
    while (replayed && !withheld && !settled && run < 15) begin
      keep = rng.chance(50);
      lose_sre(keep, 1'b0, alerts, sre_cycle, lost, executed, (refresh_limit() + 4) * interval,
               1'b1);
      if (sre_cycle < 0) begin
        withheld = 1'b1;
      end else if (lost) begin
        lost_count++;
        run++;
        if (executed) kept++;
      end else begin
        reached++;
        settled = 1'b1;
      end
      $display("RESULT run %0d: %0d SRE lost in a row, %0d executed in all, rank 0 leads its grid by %0d REF",
               runs, run, kept, device_lead(0));
    end
    alert_stop_traffic();
  end

  // Busy past the postpone limit
  rank_traffic_on(pages, 0);
  wait_cycles((refresh_limit() + 4) * interval);
  alert_stop_traffic();

  pool_all(pages);
  random_pace(10, 70);
  run_random_for(4'b1111, 2 * interval, 6);
  wait_cycles(2 * interval);
  check_lines(lines);
  check_refresh_totals();
  check_alert_end(alerts, alerts);
  $display("MEASURE %0dx mode: %0d SRE lost (%0d executed), %0d reached self-refresh, %0d runs, %0d REF replayed, self-refresh withheld %0d after %0d lost in a row, rank 0 up to %0d REF ahead and %0d behind its grid (limit %0d)",
           mode, lost_count, kept, reached, runs, doubles, withheld, run,
           watch_lead_max[0], watch_lag_max[0], refresh_limit());
  if (doubles == 0) tb_log::error("no REF was replayed after a lost SRE");
  if (!withheld)
    tb_log::error($sformatf("self-refresh still entered after %0d lost SREs in %0d runs", lost_count,
                            runs));
endtask

// =============================================================================
// sr_short_wakes_1x, sr_short_wakes_2x
// =============================================================================

// With pull-in off a rank sleeps in self-refresh and is woken by a single
// read for less than one interval, three times the postpone limit in a row.
// The partial interval before each SRE must not be lost, which the device
// model checks as postponed refreshes of its own count.
task automatic test_sr_short_wakes(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  bit           [29:0] line;
  int                  interval;
  int                  waited;
  int                  rounds;

  max_cycles       = 2_000_000;
  cfg              = maint_cfg(mode, 12480, 1'b0);
  settings         = ctrl_defaults();
  settings.pull_in = 0;
  start(cfg, settings);
  interval = cfg.refi / mode / 4;
  pick_pages(2, pages);
  fill_pages(pages);
  set_power(16'hFFFF, 32, 1'b0, 1'b1);
  watch_begin();

  rounds = 3 * refresh_limit();
  for (int round = 0; round < rounds; round++) begin
    wait_sleep(2'b01, 4 * interval, waited);
    if (waited < 0) tb_log::error($sformatf("round %0d: the rank never reported sleep", round));
    wait_cycles(rng.range(50, interval / 2));
    line = pages[rng.below(2)] + 30'(rng.below(64));
    run_txn(3, line_txn(1'b0, line, '0, '1, 8'h3));
  end

  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  pool_all(pages);
  run_random_for(4'b1111, 300, 6);
  wait_cycles(2 * interval);
  $display("MEASURE %0dx mode: %0d short wakes, %0d SRE, rank 0 up to %0d REF behind its grid (limit %0d)",
           mode, rounds, u_phy.cmd_count(0, CmdSre), watch_lag_max[0], refresh_limit());
  check_refresh_totals();
endtask
