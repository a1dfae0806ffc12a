// =============================================================================
// tb_tests_lost_rank.svh : lost SRE cases on rank 1 and both ranks
// =============================================================================

// =============================================================================
// Common steps
// =============================================================================

// The SRE of a rank is lost to an alert. With keep clear the SRE itself
// carries the parity error, so the device ignores it. With keep set the
// error is on the first command two or three cycles later, which goes to the
// other rank, so the device executes the SRE. The other rank must then be
// busy.
task automatic lose_sre_of(int rank, bit keep, bit stay, ref int alerts, output longint sre_cycle,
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
  taken     = u_phy.cmd_count(rank, CmdSre);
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
  sre_cycle = last_logged(rank, CmdSre);
  if (sre_cycle < 0 || last_logged(1 - rank, CmdSre) > sre_cycle)
    tb_log::error($sformatf("the SRE after cycle %0d went to rank %0d", sre_cycle, 1 - rank));
  lost_sre_count = u_phy.rank[rank].fgr_refs;
  if (keep) u_phy.corrupt_parity_from(CmdAny, 4 * sre_cycle + 4 * rng.range(2, 3));

  wait_alert(alerts + 1, 4000, sample);
  if (sample < 0) return;
  alerts++;
  if (!stay) set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  wait_alert_count(alerts);
  lost     = sre_cycle >= sample + 2 - lost_window && sre_cycle <= sample + 2;
  executed = u_phy.cmd_count(rank, CmdSre) != taken;
  $display("RESULT SRE of rank %0d in cycle S - %0d of alert %0d, %s, %s by the device, REF count %0d at the SRE",
           rank, sample - sre_cycle, alerts, lost ? "lost" : "outside the window",
           executed ? "executed" : "ignored", lost_sre_count);
endtask

// The next REF of a rank is followed two or three cycles later by a command
// to the other rank with a parity error, so the device executes the REF and
// recovery sends it again. The other rank must be busy.
task automatic lose_ref_of(int rank, int limit, ref int alerts, output bit lost);
  longint ref_cycle;
  longint sample;
  int     waited;
  lost      = 1'b0;
  ref_cycle = last_logged(rank, CmdRef);
  waited    = 0;
  while (last_logged(rank, CmdRef) == ref_cycle && waited < limit) begin
    @(negedge clk);
    #1;
    waited++;
  end
  if (last_logged(rank, CmdRef) == ref_cycle) begin
    tb_log::error($sformatf("no REF to rank %0d within %0d cycles", rank, waited));
    return;
  end
  ref_cycle = last_logged(rank, CmdRef);
  u_phy.corrupt_parity_from(CmdAny, 4 * ref_cycle + 4 * rng.range(2, 3));
  wait_alert(alerts + 1, 4000, sample);
  if (sample < 0) return;
  alerts++;
  wait_alert_count(alerts);
  wait_cycles(model.rfc_cycles + 64);
  lost = ref_cycle >= sample + 2 - lost_window && ref_cycle <= sample + 2;
  $display("RESULT REF of rank %0d in cycle S - %0d of alert %0d, %s, device count %0d, rank %0d leads its grid by %0d REF",
           rank, sample - ref_cycle, alerts, lost ? "lost" : "outside the window",
           u_phy.rank[rank].fgr_refs, rank, device_lead(rank));
endtask

// The ranks of the mask reach self-refresh, sleep and wake. The device
// models fail extras still owed one interval after the SRX.
task automatic sleep_and_wake_of(bit [1:0] ranks, int mode, int interval);
  int waited;
  int srx_seen [2];
  set_power(16'hFFFF, 32, 1'b0, 1'b1);
  wait_sleep(ranks, 8 * interval, waited);
  if (waited < 0) tb_log::error($sformatf("ranks %b never reported sleep", ranks));
  wait_cycles(rng.range(100, 600));
  for (int r = 0; r < 2; r++) srx_seen[r] = u_phy.cmd_count(r, CmdSrx);
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  for (int r = 0; r < 2; r++) begin
    if (!ranks[r]) continue;
    waited = 0;
    while (u_phy.cmd_count(r, CmdSrx) == srx_seen[r] && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
  end
  wait_cycles(dram_cfg.xs / 4 + mode * model.rfc_cycles + interval + 32);
  for (int r = 0; r < 2; r++)
    if (ranks[r] && u_phy.extra_refresh_owed(r) != 0)
      tb_log::error($sformatf("rank %0d: %0d extra REF still owed one interval after SRX", r,
                              u_phy.extra_refresh_owed(r)));
endtask

task automatic lost_rank_start(int mode, ref bit [29:0] pages[$], ref bit [29:0] lines[$],
                               output int interval);
  tb_dram_cfg_t cfg;
  tb_ctrl_t     settings;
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
endtask

task automatic lost_rank_finish(bit [29:0] pages[$], bit [29:0] lines[$], int interval,
                                int alerts);
  pool_all(pages);
  random_pace(10, 70);
  run_random_for(4'b1111, 2 * interval, 6);
  wait_cycles(2 * interval);
  check_lines(lines);
  check_refresh_totals();
  check_alert_end(alerts, alerts);
endtask

// =============================================================================
// lost_sre_rank1_2x, lost_sre_rank1_4x
// =============================================================================

// Rank 1 pulls in its full credit and loses three or four SREs in a row while
// rank 0 is busy. The device of rank 1 executes or ignores them in turn, and
// before an executed SRE at a count that owes no extras one REF of rank 1 is
// replayed. Rank 1 is then kept busy past the postpone limit and finally
// sleeps and wakes.
task automatic test_lost_sre_rank1(int mode);
  /*verilator no_inline_task*/
  bit [29:0] pages[$];
  bit [29:0] lines[$];
  longint    sre_cycle;
  int        interval;
  int        alerts;
  int        rounds;
  int        run;
  int        best;
  int        target;
  int        kept;
  int        ignored;
  bit        flip;
  bit        keep;
  bit        lost;
  bit        executed;

  lost_rank_start(mode, pages, lines, interval);
  flip    = rng.chance(50);
  target  = 3 + rng.below(2);
  alerts  = 0;
  rounds  = 0;
  run     = 0;
  best    = 0;
  kept    = 0;
  ignored = 0;
  while (best < target && rounds < 16) begin
    rounds++;

    // Traffic on both ranks, then rank 1 idle with its full pull-in
    if (run == 0 || rng.chance(50)) begin
      pool_all(pages);
      random_pace(10, 70);
      run_random_for(4'b1111, rng.range(200, 2 * interval), 6);
    end
    rank_traffic_on(pages, 0);
    if (run == 0) wait_ref_settled(1, model.rfc_cycles + 32, 4 * interval);
    $display("RESULT round %0d: rank 1 leads its grid by %0d REF before the SRE", rounds,
             device_lead(1));

    keep = (run % 2) == flip;
    if (keep && u_phy.rank[1].fgr_refs % mode == 0) lose_ref_of(1, room_wait_intervals() * interval, alerts, lost);
    lose_sre_of(1, keep, 1'b0, alerts, sre_cycle, lost, executed);
    alert_stop_traffic();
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

    wait_cycles(dram_cfg.xs / 4 + (mode + 1) * model.rfc_cycles + 64);
    $display("RESULT round %0d: %0d lost in a row, rank 1 leads its grid by %0d REF after the recovery",
             rounds, run, device_lead(1));
  end

  // Rank 1 busy past the postpone limit, so its refresh is forced
  rank_traffic_on(pages, 1);
  wait_cycles((refresh_limit() + 4) * interval);
  alert_stop_traffic();

  rank_traffic_on(pages, 0);
  sleep_and_wake_of(2'b10, mode, interval);
  alert_stop_traffic();

  lost_rank_finish(pages, lines, interval, alerts);
  $display("MEASURE %0dx mode, rank 1: %0d alerts, %0d lost SRE in a row (target %0d), %0d executed and %0d ignored, up to %0d REF ahead and %0d behind its grid (limit %0d)",
           mode, alerts, best, target, kept, ignored, watch_lead_max[1], watch_lag_max[1],
           refresh_limit());
  if (best < target)
    tb_log::error($sformatf("only %0d SRE lost in a row, %0d aimed at", best, target));
  if (kept == 0) tb_log::error("no lost SRE was executed by the device");
  if (ignored == 0) tb_log::error("no lost SRE was ignored by the device");
endtask

// =============================================================================
// lost_ref_blocked_rank1_2x, lost_ref_blocked_rank1_4x
// =============================================================================

// Rank 1 pulls in its full credit and its device ignores a lost SRE. The
// next one or two REF commands of rank 1 are each followed two or three
// cycles later by a command to rank 0 with a parity error, so the device
// executes each of them and recovery sends it again. Two rounds.
task automatic test_lost_ref_blocked_rank1(int mode);
  /*verilator no_inline_task*/
  bit [29:0] pages[$];
  bit [29:0] lines[$];
  longint    sre_cycle;
  int        interval;
  int        alerts;
  int        doubles;
  int        hits;
  bit        lost;
  bit        executed;

  lost_rank_start(mode, pages, lines, interval);
  alerts  = 0;
  doubles = 0;
  for (int round = 1; round <= 2; round++) begin
    pool_all(pages);
    random_pace(10, 70);
    run_random_for(4'b1111, rng.range(200, 2 * interval), 6);
    rank_traffic_on(pages, 0);
    wait_ref_settled(1, model.rfc_cycles + 32, 4 * interval);
    $display("RESULT round %0d: rank 1 leads its grid by %0d REF before the SRE", round,
             device_lead(1));
    lose_sre_of(1, 1'b0, 1'b0, alerts, sre_cycle, lost, executed);
    if (sre_cycle < 0 || !lost) begin
      tb_log::error($sformatf("round %0d: the SRE was not lost", round));
      alert_stop_traffic();
      break;
    end

    hits = 1 + rng.below(2);
    for (int k = 0; k < hits; k++) begin
      lose_ref_of(1, (refresh_limit() + 4) * interval, alerts, lost);
      if (lost) doubles++;
    end
    wait_cycles(2 * interval);
    alert_stop_traffic();
  end

  rank_traffic_on(pages, 0);
  sleep_and_wake_of(2'b10, mode, interval);
  alert_stop_traffic();

  lost_rank_finish(pages, lines, interval, alerts);
  $display("MEASURE %0dx mode, rank 1: %0d alerts, %0d REF in the window of an alert after a lost SRE, up to %0d REF ahead and %0d behind its grid (limit %0d)",
           mode, alerts, doubles, watch_lead_max[1], watch_lag_max[1], refresh_limit());
  if (doubles == 0) tb_log::error("no REF of rank 1 was lost while pull-in was blocked");
endtask

// =============================================================================
// lost_sre_worst_rank1_2x, lost_sre_worst_rank1_4x
// =============================================================================

// Rank 1 pulls in its full credit, its device ignores a lost SRE, and one
// REF of rank 1 is executed and replayed. Further SREs of rank 1 are lost,
// each executed or ignored at random, until none comes for the postpone
// limit plus four intervals (at most 16 entries). An SRE that reaches
// self-refresh starts the run again, up to eight runs. Rank 1 is then busy
// as long. The spare count is at least the lost REF plus the extras that
// the recovery of each SRE lost in doubt loads, and nothing lowers it, so
// once that reaches twice the pull-in limit no SRE may come.
task automatic test_lost_sre_worst_rank1(int mode);
  /*verilator no_inline_task*/
  bit [29:0] pages[$];
  bit [29:0] lines[$];
  longint    sre_cycle;
  int        interval;
  int        alerts;
  int        lost_count;
  int        reached;
  int        kept;
  int        doubles;
  int        runs;
  int        run;
  int        spare;
  int        pull_limit;
  bit        replayed;
  bit        settled;
  bit        withheld;
  bit        keep;
  bit        lost;
  bit        executed;

  lost_rank_start(mode, pages, lines, interval);
  pull_limit = (mode == 1) ? 8 : 7 * mode;
  spare      = 0;
  alerts     = 0;
  lost_count = 0;
  kept       = 0;
  doubles    = 0;
  reached    = 0;
  runs       = 0;
  withheld   = 1'b0;
  while (!withheld && runs < 8) begin
    runs++;

    // Full pull-in, an ignored lost SRE and a replayed REF
    pool_all(pages);
    random_pace(10, 70);
    run_random_for(4'b1111, rng.range(200, 2 * interval), 6);
    rank_traffic_on(pages, 0);
    wait_ref_settled(1, model.rfc_cycles + 32, 4 * interval);
    $display("RESULT run %0d: rank 1 leads its grid by %0d REF before the first SRE", runs,
             device_lead(1));
    lose_sre_of(1, 1'b0, 1'b0, alerts, sre_cycle, lost, executed);
    if (sre_cycle < 0 || !lost || executed)
      tb_log::error($sformatf("run %0d: the first SRE was not lost and ignored", runs));
    if (lost) lost_count++;
    replayed = 1'b0;
    for (int k = 0; k < 4 && !replayed; k++) begin
      lose_ref_of(1, (refresh_limit() + 4) * interval, alerts, lost);
      replayed = lost;
    end
    if (replayed) doubles++;
    if (replayed) spare++;

    // SREs lost until self-refresh is withheld. A settled self-refresh clears
    // the count doubt, so the extras stop and the run must start again.
    run     = 0;
    settled = 1'b0;
    while (replayed && !withheld && !settled && run < 16) begin
      keep = rng.chance(50);
      lose_sre_of(1, keep, 1'b0, alerts, sre_cycle, lost, executed,
                  (refresh_limit() + 4) * interval, 1'b1);
      if (sre_cycle >= 0 && spare >= 2 * pull_limit)
        tb_log::error($sformatf(
                      "run %0d: SRE at cycle %0d with the count in doubt and a spare count of at least %0d",
                      runs, sre_cycle, spare));
      if (sre_cycle < 0) begin
        withheld = 1'b1;
      end else if (lost) begin
        lost_count++;
        run++;
        spare += mode;
        if (executed) kept++;
      end else begin
        reached++;
        settled = 1'b1;
      end
      $display("RESULT run %0d: %0d SRE of rank 1 lost in a row, %0d executed in all, rank 1 leads its grid by %0d REF, spare count at least %0d",
               runs, run, kept, device_lead(1), spare);
    end
    alert_stop_traffic();
  end

  rank_traffic_on(pages, 1);
  wait_cycles((refresh_limit() + 4) * interval);
  alert_stop_traffic();

  lost_rank_finish(pages, lines, interval, alerts);
  $display("MEASURE %0dx mode, rank 1: %0d SRE lost (%0d executed), %0d reached self-refresh, %0d runs, %0d REF replayed, self-refresh withheld %0d after %0d lost in a row at a spare count of at least %0d, up to %0d REF ahead and %0d behind its grid (limit %0d)",
           mode, lost_count, kept, reached, runs, doubles, withheld, run, spare, watch_lead_max[1],
           watch_lag_max[1], refresh_limit());
  if (doubles == 0) tb_log::error("no REF was replayed after a lost SRE");
  if (!withheld)
    tb_log::error($sformatf("self-refresh still entered after %0d lost SREs in %0d runs", lost_count,
                            runs));
endtask

// =============================================================================
// lost_sre_both_2x, lost_sre_both_4x
// =============================================================================

// Rank 0 sleeps in self-refresh while rank 1 loses its SRE, so the alert and
// its recovery come with one rank asleep. In every second round one REF of
// rank 1 is first replayed after an alert from rank 0. Self-refresh stays
// enabled, so both ranks are then in self-refresh, and they are woken
// together. Four rounds, then both ranks sleep through short wakes of rank
// 1 for the postpone limit.
task automatic test_lost_sre_both(int mode);
  /*verilator no_inline_task*/
  bit [29:0] pages[$];
  bit [29:0] lines[$];
  bit [29:0] line;
  longint    sre_cycle;
  longint    began;
  int        interval;
  int        alerts;
  int        waited;
  int        aimed;
  int        wakes;
  bit        lost;
  bit        executed;

  lost_rank_start(mode, pages, lines, interval);
  alerts = 0;
  aimed  = 0;
  for (int round = 1; round <= 4; round++) begin
    pool_all(pages);
    random_pace(10, 70);
    run_random_for(4'b1111, rng.range(200, interval), 6);

    // One REF of rank 1 replayed in every second round
    if (round % 2 == 0) begin
      rank_traffic_on(pages, 0);
      lose_ref_of(1, room_wait_intervals() * interval, alerts, lost);
      alert_stop_traffic();
    end

    // Rank 0 into self-refresh while rank 1 is busy
    rank_traffic_on(pages, 1);
    set_power(16'hFFFF, 32, 1'b0, 1'b1);
    wait_sleep(2'b01, 8 * interval, waited);
    if (waited < 0) tb_log::error($sformatf("round %0d: rank 0 never reported sleep", round));

    // A long idle time keeps rank 1 awake until its SRE is armed, and
    // clearing PWR2.sr_en instead would wake rank 0
    set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b1);
    alert_stop_traffic();

    // SRE of rank 1 lost with rank 0 asleep, then both in self-refresh
    $display("RESULT round %0d: rank 1 leads its grid by %0d REF before the SRE, rank 0 by %0d",
             round, device_lead(1), device_lead(0));
    lose_sre_of(1, 1'b0, 1'b1, alerts, sre_cycle, lost, executed);
    if (sre_cycle < 0) break;
    if (lost && !executed) aimed++;
    wait_sleep(2'b11, 8 * interval, waited);
    if (waited < 0) tb_log::error($sformatf("round %0d: both ranks never reported sleep", round));
    wait_cycles(rng.range(100, 600));
    set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
    wait_cycles(dram_cfg.xs / 4 + mode * model.rfc_cycles + interval + 32);
    for (int r = 0; r < 2; r++)
      if (u_phy.extra_refresh_owed(r) != 0)
        tb_log::error($sformatf("round %0d: rank %0d owes %0d extra REF one interval after SRX",
                                round, r, u_phy.extra_refresh_owed(r)));
    $display("RESULT round %0d: after the wake rank 0 leads its grid by %0d REF, rank 1 by %0d",
             round, device_lead(0), device_lead(1));
  end

  // Both ranks asleep, rank 1 woken by single reads for short spells. Rank 1
  // keeps its debt through self-refresh and can enter it as low as the
  // spare count minus L. The REF that make its count whole after a wake are
  // pull-ins, which wait until the debt is above the spare count minus P, so
  // the first wake can take L - P + mode ticks.
  set_power(16'hFFFF, 32, 1'b0, 1'b1);
  wakes = refresh_limit() + 4;
  for (int k = 0; k < wakes; k++) begin
    began = longint'(tb_log::cycle);
    wait_sleep(2'b11, (2 * mode + 1) * interval, waited);
    if (waited < 0) begin
      tb_log::error($sformatf("wake %0d: the ranks never reported sleep", k));
      $display("RESULT wake %0d: REF of rank 1 at %s after the wait began, rank 0 %s self-refresh, rank 1 leads its grid by %0d REF",
               k, ref_offsets(1, began), u_phy.model.chan.in_sr[0] ? "in" : "out of",
               device_lead(1));
    end
    wait_cycles(rng.range(50, interval / 2));
    line = pages[2 * rng.below(3) + 1] + 30'(rng.below(64));
    run_txn(3, line_txn(1'b0, line, '0, '1, 8'h3));
  end
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);

  lost_rank_finish(pages, lines, interval, alerts);
  $display("MEASURE %0dx mode, both ranks: %0d alerts, %0d SRE of rank 1 lost and ignored with rank 0 asleep, %0d short wakes, up to %0d and %0d REF ahead and %0d and %0d behind (limit %0d)",
           mode, alerts, aimed, wakes, watch_lead_max[0], watch_lead_max[1], watch_lag_max[0],
           watch_lag_max[1], refresh_limit());
  if (aimed == 0) tb_log::error("no SRE of rank 1 was lost and ignored with rank 0 asleep");
endtask
