// =============================================================================
// tb_tests_sr_credit.svh : refresh credit carried through self-refresh
// =============================================================================

// =============================================================================
// Self-refresh account
// =============================================================================

bit        keep_on;
int        keep_reach;
int        keep_interval;
bit [29:0] keep_pages       [2][$];
int        keep_refs        [2];
int        keep_sre         [2];
int        keep_srx         [2];
int        keep_since_srx   [2];
int        keep_entries     [2];
int        keep_full        [2];
int        keep_credit_max  [2];
int        keep_credit_sum  [2];
int        keep_lead_max    [2];
bit        keep_lead_failed [2];

function automatic void keep_begin(int reach);
  keep_reach = reach;
  for (int r = 0; r < 2; r++) begin
    keep_refs[r]        = u_phy.cmd_count(r, CmdRef);
    keep_sre[r]         = u_phy.cmd_count(r, CmdSre);
    keep_srx[r]         = u_phy.cmd_count(r, CmdSrx);
    keep_since_srx[r]   = 1;
    keep_entries[r]     = 0;
    keep_full[r]        = 0;
    keep_credit_max[r]  = -(1 << 20);
    keep_credit_sum[r]  = 0;
    keep_lead_max[r]    = 0;
    keep_lead_failed[r] = 1'b0;
  end
  keep_on = 1'b1;
endfunction

// Without alerts the controller and the device count the same REF, and the
// controller grid ticks at most one interval ahead of the device grid. A
// debt that never falls below minus the pull-in limit P therefore holds
// the device at P pulled in or fewer, which is tighter than the device
// limit in 2x and 4x mode.
function automatic void keep_step();
  int count;
  int pulled;
  for (int r = 0; r < rank_count(); r++) begin
    count = u_phy.cmd_count(r, CmdRef);
    keep_since_srx[r] += count - keep_refs[r];
    keep_refs[r] = count;

    // Entry, sampled while the rank sleeps
    count = u_phy.cmd_count(r, CmdSre);
    if (count != keep_sre[r]) begin
      keep_sre[r] = count;
      if (keep_since_srx[r] == 0)
        tb_log::error($sformatf("rank %0d: SRE without a REF since the last SRX", r));
      if (u_phy.model.chan.in_sr[r]) begin
        pulled = int'(u_phy.rank[r].refs_done - u_phy.rank[r].sr_elapsed) - 1;
        keep_entries[r]++;
        keep_credit_sum[r] += pulled;
        if (pulled > keep_credit_max[r]) keep_credit_max[r] = pulled;
        if (pulled >= race_pull_in_limit() - 2) keep_full[r]++;
      end
    end

    count = u_phy.cmd_count(r, CmdSrx);
    if (count != keep_srx[r]) begin
      keep_srx[r]       = count;
      keep_since_srx[r] = 0;
    end

    if (u_phy.rank[r].pulled_in_max > keep_lead_max[r])
      keep_lead_max[r] = u_phy.rank[r].pulled_in_max;
    if (keep_lead_max[r] > keep_reach && !keep_lead_failed[r]) begin
      keep_lead_failed[r] = 1'b1;
      tb_log::error($sformatf(
                    "rank %0d: device %0d REF pulled in, the controller debt may reach %0d",
                    r,
                    keep_lead_max[r],
                    -keep_reach
                    ));
    end
  end
endfunction

always @(negedge clk) if (keep_on && rst_n) keep_step();

function automatic void keep_summary(int least_entries, int least_full);
  for (int r = 0; r < rank_count(); r++) begin
    $display(
        "MEASURE %0dx mode rank %0d: %0d settled SRE, %0d with the full credit, up to %0d pulled in at the SRE (mean %0.1f), device up to %0d pulled in (reach %0d, limit %0d) and %0d postponed (limit %0d)",
        dram_cfg.ref_mode, r, keep_entries[r], keep_full[r], keep_credit_max[r],
        real'(keep_credit_sum[r]) / (keep_entries[r] > 0 ? keep_entries[r] : 1), keep_lead_max[r],
        keep_reach, refresh_limit(), watch_lag_max[r], refresh_limit());
    if (keep_entries[r] < least_entries)
      tb_log::error($sformatf("rank %0d: %0d settled SRE, %0d required", r, keep_entries[r],
                              least_entries));
    if (keep_full[r] < least_full)
      tb_log::error($sformatf("rank %0d: %0d SRE with the full credit, %0d required", r,
                              keep_full[r], least_full));
  end
endfunction

// =============================================================================
// Common steps
// =============================================================================

task automatic keep_burst(bit [1:0] ranks, int cycles);
  bit [29:0] pool[$];
  for (int r = 0; r < 2; r++) if (ranks[r]) foreach (keep_pages[r][i]) pool.push_back(keep_pages[r][i]);
  pool_all(pool);
  random_pace(10, 60);
  run_random_for(4'b1111, cycles, 6);
endtask

// One read wakes one rank, which then goes back to sleep
task automatic keep_short_wake(int rank, int limit);
  bit [29:0] line;
  int        waited;
  line = keep_pages[rank][rng.below(keep_pages[rank].size())] + 30'(rng.below(64));
  run_txn(3, line_txn(1'b0, line, '0, '1, 8'h3));
  wait_sleep(2'(1 << rank), limit, waited);
  if (waited < 0) tb_log::error($sformatf("rank %0d did not sleep again after a short wake", rank));
endtask

task automatic keep_wait_pulled(bit [1:0] ranks);
  int limit;
  limit = (race_pull_in_limit() + 2) * (model.rfc_cycles + RaceStepCycles) + 2 * keep_interval;
  for (int r = 0; r < rank_count(); r++)
    if (ranks[r]) wait_ref_settled(r, model.rfc_cycles + 32, limit);
endtask

// =============================================================================
// sr_credit_kept_1x, sr_credit_kept_2x, sr_credit_kept_4x
// =============================================================================

localparam int KeepRounds = 36;
localparam int KeepMinEntries = 16;
localparam int KeepMinFull = 3;
localparam int KeepMinShort = 8;

// Two ranks with pull-in and self-refresh on take bursts of random traffic,
// to one rank or both, and idle gaps. A round is one of four kinds: a short
// PWR.sr_idle below one interval; an sr_idle of P + 2 intervals, so the
// rank pulls in early in the gap the credit that its ticks use up before
// the entry; the full credit pulled in with PWR2.sr_en clear and
// self-refresh entered right after with it; or two to four wakes by a
// single read. A device that keeps its credit through self-refresh must
// stay within the pull-in reach of the controller throughout. An entry
// counts as one with the full credit at P - 2 pulled in or more, because a
// tick can pass between the last pull-in and the SRE.
task automatic test_sr_credit_kept(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] all_pages[$];
  bit           [ 1:0] ranks;
  int                  kinds    [4];
  int                  short_wakes;
  int                  sr_idle;
  int                  limit;
  int                  waited;
  int                  kind;
  int                  wakes;

  max_cycles       = 1_500_000;
  cfg              = maint_cfg(mode, 3120, 1'b1);
  settings         = ctrl_defaults();
  settings.pull_in = 1;
  start(cfg, settings);
  watch_begin();
  keep_interval = int'(refresh_interval_nck() / 4);
  for (int r = 0; r < 2; r++) begin
    keep_pages[r].delete();
    for (int k = 0; k < 2; k++) keep_pages[r].push_back(race_page(r));
    foreach (keep_pages[r][i]) all_pages.push_back(keep_pages[r][i]);
  end
  fill_pages(all_pages);
  traffic.write_pct = 50;
  keep_begin(race_pull_in_limit());

  foreach (kinds[k]) kinds[k] = 0;
  short_wakes = 0;
  for (int round = 0; round < KeepRounds; round++) begin
    kind = rng.below(4);
    kinds[kind]++;
    ranks = 2'(rng.range(1, 3));
    case (kind)
      0: begin
        sr_idle = rng.range(keep_interval / 4, keep_interval - 1);
        set_power(16'hFFFF, sr_idle, 1'b0, 1'b1);
        keep_burst(ranks, rng.range(50, 3 * keep_interval));
        wait_cycles(sr_idle + race_drain_cycles() + rng.range(0, 2 * keep_interval));
      end
      1: begin
        sr_idle = (race_pull_in_limit() + 2) * keep_interval;
        set_power(16'hFFFF, sr_idle, 1'b0, 1'b1);
        keep_burst(ranks, rng.range(50, 3 * keep_interval));
        limit = race_sre_limit(sr_idle) + keep_interval;
        wait_sleep(2'b11, limit, waited);
        if (waited < 0) tb_log::error($sformatf("round %0d: the ranks never slept", round));
        wait_cycles(rng.range(0, 2 * keep_interval));
      end
      2: begin
        set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
        keep_burst(ranks, rng.range(50, 3 * keep_interval));
        wait_cycles(race_drain_cycles());
        keep_wait_pulled(2'b11);
        set_power(16'hFFFF, 32, 1'b0, 1'b1);
        wait_sleep(2'b11, race_sre_limit(32), waited);
        if (waited < 0) tb_log::error($sformatf("round %0d: the ranks never slept", round));
        wait_cycles(rng.range(keep_interval, 4 * keep_interval));
      end
      default: begin
        set_power(16'hFFFF, 32, 1'b0, 1'b1);
        wait_sleep(2'b11, race_sre_limit(32), waited);
        if (waited < 0) tb_log::error($sformatf("round %0d: the ranks never slept", round));
        wakes = rng.range(2, 4);
        for (int k = 0; k < wakes; k++) begin
          keep_short_wake(rng.below(2), race_sre_limit(32));
          short_wakes++;
          wait_cycles(rng.range(0, keep_interval));
        end
      end
    endcase
  end

  // Awake to the end
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  keep_burst(2'b11, 300);
  wait_cycles(2 * keep_interval);
  keep_on = 1'b0;
  for (int r = 0; r < 2; r++) race_sre_report(r);
  $display("MEASURE %0dx mode: %0d rounds (%0d, %0d, %0d and %0d of the four kinds), %0d short wakes, %0d cycles",
           mode, KeepRounds, kinds[0], kinds[1], kinds[2], kinds[3], short_wakes, tb_log::cycle);
  keep_summary(KeepMinEntries, KeepMinFull);
  if (short_wakes < KeepMinShort)
    tb_log::error($sformatf("%0d short wakes, %0d required", short_wakes, KeepMinShort));
  check_refresh_totals();
endtask

// =============================================================================
// lost_sre_credit_2x, lost_sre_credit_4x
// =============================================================================

localparam int LostCreditRounds = 3;
localparam int LostCreditIntervals = 20;

// Rank 0 pulls in its full credit with self-refresh off, then takes an SRE
// that an alert makes lost, three times or as often as +LOST_ROUNDS says.
// Under +SRE_EXECUTED the parity error is on a command to rank 1 two or
// three cycles after the SRE, so the device executes the SRE unless that
// command falls within tPAR_UNKNOWN of it, and otherwise the SRE carries it
// and the device ignores it. Either device keeps its credit, and one that
// executed the SRE missed the ticks of the alert window, which the
// controller adds to its spare count, so the device stays within the
// pull-in reach P. The shift of the device grid is summed over the rounds.
// +LOST_ROUNDS asks for a sum past one interval, where a spare count
// without the lag would leave the device one REF past the reach. After the
// last lost SRE the rank runs on for at least 20 of its own intervals, with
// traffic, real self-refresh entries and a busy stretch past the postpone
// limit.
task automatic test_lost_sre_credit(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  bit           [29:0] lines    [$];
  longint              sre_cycle;
  longint              start_elapsed;
  longint              lead_before;
  longint              lead_after;
  int                  alerts;
  int                  lost_count;
  int                  credited;
  int                  kept;
  int                  rounds;
  int                  interval;
  int                  waited;
  bit                  keep;
  bit                  lost;
  bit                  executed;
  bit                  owes;
  int                  counted;
  int                  wanted;
  longint              grid_before;
  longint              grid_shift;

  max_cycles = 3_000_000;
  wanted     = LostCreditRounds;
  void'($value$plusargs("LOST_ROUNDS=%d", wanted));
  keep       = $test$plusargs("SRE_EXECUTED");
  cfg        = maint_cfg(mode, 12480, 1'b1);
  settings   = ctrl_defaults();
  alert_start_window(cfg, settings, lost_window);
  interval      = cfg.refi / mode / 4;
  keep_interval = interval;
  pick_rank_pages(3, pages);
  page_lines(pages, lines);
  fill_pages(pages);
  traffic.write_pct = 50;
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  watch_begin();
  keep_begin(race_pull_in_limit());

  alerts     = 0;
  lost_count = 0;
  credited   = 0;
  kept       = 0;
  rounds     = 0;
  grid_shift = 0;
  while (lost_count < wanted && rounds < 2 * wanted) begin
    rounds++;
    pool_all(pages);
    random_pace(10, 70);
    run_random_for(4'b1111, rng.range(200, 2 * interval), 6);
    rank_traffic_on(pages, 1);
    wait_ref_settled(0, model.rfc_cycles + 32, 4 * interval);
    lead_before = device_lead(0) - 1;
    grid_before = u_phy.rank[0].ref_start_t;
    lose_sre(keep, 1'b0, alerts, sre_cycle, lost, executed);
    alert_stop_traffic();
    if (sre_cycle < 0) break;
    wait_cycles(cfg.xs / 4 + (mode + 1) * model.rfc_cycles + 64);
    lead_after = device_lead(0) - 1;
    if (lost) grid_shift += u_phy.rank[0].ref_start_t - grid_before;
    $display("RESULT round %0d: SRE %s and %s by the device, rank 0 %0d pulled in before, %0d after the recovery",
             rounds, lost ? "lost" : "not lost", executed ? "executed" : "ignored", lead_before, lead_after);
    if (executed && !keep)
      tb_log::error($sformatf("round %0d: the device executed an SRE with a parity error", rounds));
    if (!lost) continue;
    lost_count++;
    if (executed) kept++;
    if (lead_before >= race_pull_in_limit() - 2) credited++;
  end
  if (lost_count < wanted)
    tb_log::error($sformatf("%0d SRE lost in %0d rounds, %0d required", lost_count, rounds,
                            wanted));
  $display("MEASURE device grid of rank 0 %0d nCK behind after the lost SREs, interval %0d nCK",
           grid_shift, cfg.refi / mode);
  if ($test$plusargs("LOST_ROUNDS") && keep && grid_shift <= cfg.refi / mode)
    tb_log::error("the lost SREs moved the device grid by one interval or less");
  if (credited == 0) tb_log::error("no SRE was lost with the full credit pulled in");
  if (keep && kept == 0) tb_log::error("no lost SRE was executed by the device");

  // Twenty intervals of the device grid, which stops in self-refresh
  start_elapsed = elapsed_intervals(0);
  rounds        = 0;
  while ((rounds < 3 || elapsed_intervals(0) < start_elapsed + LostCreditIntervals + 2) &&
         rounds < 12) begin
    rounds++;
    case (rounds % 3)
      1: begin
        rank_traffic_on(pages, 0);
        random_pace(10, 70);
        wait_cycles((refresh_limit() + 4) * interval);
        alert_stop_traffic();
      end
      2: begin
        rank_traffic_on(pages, 1);
        random_pace(10, 70);
        sleep_and_wake(mode, interval, owes, counted);
        alert_stop_traffic();
      end
      default: begin
        pool_all(pages);
        random_pace(10, 70);
        run_random_for(4'b1111, rng.range(interval, 3 * interval), 6);
        set_power(16'hFFFF, rng.range(interval / 4, interval), 1'b0, 1'b1);
        wait_sleep(2'b11, race_sre_limit(interval), waited);
        if (waited < 0) tb_log::error("the ranks never slept after the traffic");
        wait_cycles(rng.range(interval, 3 * interval));
        set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
      end
    endcase
  end
  pool_all(pages);
  run_random_for(4'b1111, 2 * interval, 6);
  wait_cycles(2 * interval);
  keep_on = 1'b0;
  check_lines(lines);
  check_refresh_totals();
  check_alert_end(alerts, alerts);
  $display("MEASURE %0dx mode: %0d SRE lost (%0d executed by the device), %0d with the full credit, %0d intervals of rank 0 after the last, rank 0 up to %0d pulled in (reach %0d) and %0d postponed (limit %0d), %0d cycles",
           mode, lost_count, kept, credited,
           elapsed_intervals(0) - start_elapsed, keep_lead_max[0], keep_reach, watch_lag_max[0],
           refresh_limit(), tb_log::cycle);
  if (elapsed_intervals(0) < start_elapsed + LostCreditIntervals)
    tb_log::error($sformatf("%0d intervals of rank 0 after the lost SREs, %0d required",
                            elapsed_intervals(0) - start_elapsed, LostCreditIntervals));
endtask

// =============================================================================
// alert_ref_budget_1x, alert_ref_budget_4x
// =============================================================================

// Uncertain REF per rank since reset, from the DFI log. A REF is lost when
// its DFI cycle lies within [S + 2 - W, S + 2] of an alert sample S. One at
// the edge of that range, within a cycle of it, counts as maybe.
typedef struct {
  longint cycle;
  int     rank;
  int     alert;
  bit     at_edge;
} budget_ref_t;

budget_ref_t budget_lost[$];
bit          budget_on;
int          budget_hits;
int          budget_misses;
int          budget_sre;

function automatic void budget_collect(longint upto);
  longint      cycle;
  longint      sample;
  budget_ref_t entry;
  budget_lost.delete();
  budget_sre = 0;
  foreach (u_mon.log_cmds[i]) begin
    cycle = u_mon.log_cmds[i].cycle;
    if (cycle > upto) break;
    if (u_mon.log_cmds[i].cmd.kind == CmdSre) budget_sre++;
    if (u_mon.log_cmds[i].cmd.kind != CmdRef) continue;
    foreach (alert_falls[a]) begin
      sample = alert_falls[a];
      if (cycle < sample + 1 - alert_window || cycle > sample + 3) continue;
      entry.cycle = cycle;
      entry.rank  = u_mon.log_cmds[i].cmd.rank;
      entry.alert = a;
      entry.at_edge  = (cycle < sample + 3 - alert_window || cycle > sample + 1);
      budget_lost.push_back(entry);
      break;
    end
  end
endfunction

// Counts up to and including alert a: sure REF and sure plus maybe
function automatic void budget_counts(int a, output int sure[2], output int most[2]);
  for (int r = 0; r < 2; r++) begin
    sure[r] = 0;
    most[r] = 0;
  end
  foreach (budget_lost[i]) begin
    if (budget_lost[i].alert > a) continue;
    most[budget_lost[i].rank]++;
    if (!budget_lost[i].at_edge) sure[budget_lost[i].rank]++;
  end
endfunction

// The REF commands of the schedule are followed two or three cycles later
// by a parity error on the next command, one at a time. An error with no
// command within three cycles of its REF is withdrawn.
task automatic budget_hit_refs(int guard);
  longint seen;
  longint ref_cycle;
  seen = u_mon.counts[CmdRef];
  while (budget_on) begin
    @(negedge clk);
    #1;
    if (u_mon.counts[CmdRef] == seen) continue;
    seen = u_mon.counts[CmdRef];
    if (u_phy.model.corrupt_queue.size() != 0) continue;
    if (alert_falls.size() != 0 && longint'(tb_log::cycle) < alert_falls[$] + guard) continue;
    ref_cycle = last_ref_cycle();
    u_phy.corrupt_parity_from(CmdAny, 4 * (ref_cycle + 2));
    budget_hits++;
    while (longint'(tb_log::cycle) <= ref_cycle + 3) begin
      @(negedge clk);
      #1;
    end
    if (u_phy.model.corrupt_queue.size() != 0) begin
      void'(u_phy.model.corrupt_queue.pop_back());
      budget_hits--;
      budget_misses++;
    end
  end
endtask

// Two ranks with pull-in on and self-refresh off. Phases keep rank 0, rank
// 1, both or neither busy, and REF are lost to alerts one by one until the
// controller takes its fatal stop. Each lost REF is uncertain, and with
// self-refresh off no SRX brings extras and nothing lowers the spare count,
// so the stop must come with the lost mark of the alert that takes one rank
// to 2L uncertain REF, and not before. The controller is then reset under
// traffic and must start over with its full pull-in reach, for at least 20
// intervals without an alert.
localparam int BudgetGuard = 400;
localparam int BudgetStopCycles = 16;
localparam int BudgetAfterIntervals = 20;

task automatic test_alert_ref_budget(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages      [$];
  bit           [31:0] value;
  longint              started;
  longint              phase_end;
  longint              fatal_cycle;
  longint              commands;
  longint              stop_sample;
  int                  sure       [2];
  int                  most       [2];
  int                  prior_sure [2];
  int                  prior_most [2];
  int                  lead_most  [2];
  int                  lag_most   [2];
  int                  budget;
  int                  limit;
  int                  interval;
  int                  busy;
  int                  phases;
  int                  stop_alert;
  int                  alerts_before;
  int                  run;
  int                  waited;
  int                  elapsed_start;
  int                  late_before;
  int                  empty;

  limit  = 8 * mode;
  budget = 2 * limit - 1;
  run    = 800_000;
  void'($value$plusargs("RUN_CYCLES=%d", run));
  max_cycles = run + 300_000;
  cfg        = maint_cfg(mode, 3120 * mode, 1'b1);
  settings   = ctrl_defaults();
  alert_start_window(cfg, settings, 12);
  interval = int'(refresh_interval_nck() / 4);
  reg_read(RegPwr2, value);
  if (value[1]) tb_log::error("PWR2.sr_en set at its reset value");
  reg_write(RegIntEnable, 32'h8);
  pick_rank_pages(3, pages);
  fill_pages(pages);
  traffic.write_pct = 50;
  watch_begin();

  // The stop leaves each device to fall one REF past the postpone limit
  u_phy.rank[0].late_allowed = 1;
  u_phy.rank[1].late_allowed = 1;

  budget_hits   = 0;
  budget_misses = 0;
  budget_on     = 1'b1;
  fork
    budget_hit_refs(BudgetGuard);
  join_none

  // Phases until the stop
  fatal_cycle = -1;
  started     = longint'(tb_log::cycle);
  phases      = 0;
  while (fatal_cycle < 0 && longint'(tb_log::cycle) < started + run) begin
    busy = rng.below(4);
    alert_traffic_on = 1'b0;
    wait_cycles(2);
    if (busy < 2) begin
      rank_traffic_on(pages, busy);
    end else if (busy == 2) begin
      pool_all(pages);
      alert_traffic_on = 1'b1;
      fork
        alert_random_traffic(4'b1111, 8);
      join_none
    end
    random_pace(10, 70);
    phases++;
    phase_end = longint'(tb_log::cycle) + rng.range(2, 6) * interval;
    while (fatal_cycle < 0 && longint'(tb_log::cycle) < phase_end) begin
      @(negedge clk);
      if (irq) fatal_cycle = longint'(tb_log::cycle);
    end
  end
  late_before = u_phy.rank[0].late_taken + u_phy.rank[1].late_taken;
  budget_on        = 1'b0;
  alert_traffic_on = 1'b0;
  for (int r = 0; r < 2; r++) begin
    lead_most[r] = u_phy.rank[r].pulled_in_max;
    lag_most[r]  = watch_lag_max[r];
  end
  if (fatal_cycle < 0) begin
    tb_log::error($sformatf("no fatal stop in %0d cycles, %0d alerts", run, alert_falls.size()));
    foreach (master[p]) master[p].drop_all();
    return;
  end

  // A parity error still armed is withdrawn
  wait_cycles(alert_window + 24);
  if (u_phy.model.corrupt_queue.size() != 0) begin
    void'(u_phy.model.corrupt_queue.pop_back());
    budget_hits--;
  end

  // The alert of the stop, and the counts up to it and up to the one before
  stop_alert = -1;
  foreach (alert_falls[a])
    if (alert_falls[a] <= fatal_cycle && alert_falls[a] + BudgetStopCycles >= fatal_cycle)
      stop_alert = a;
  budget_collect(fatal_cycle);
  if (stop_alert < 0) begin
    tb_log::error($sformatf("fatal stop at cycle %0d, not within %0d cycles of an alert sample",
                            fatal_cycle, BudgetStopCycles));
    stop_alert = alert_falls.size() - 1;
  end
  stop_sample = alert_falls[stop_alert];
  budget_counts(stop_alert, sure, most);
  budget_counts(stop_alert - 1, prior_sure, prior_most);
  $display("MEASURE %0dx mode: fatal stop at cycle %0d, alert %0d of %0d sampled at %0d, uncertain REF since reset %0d and %0d (%0d and %0d at the edge), before that alert %0d and %0d, budget %0d",
           mode, fatal_cycle, stop_alert + 1, alert_falls.size(), stop_sample, sure[0], sure[1],
           most[0] - sure[0], most[1] - sure[1], prior_most[0], prior_most[1], budget);
  if (most[0] <= budget && most[1] <= budget)
    tb_log::error($sformatf(
                  "fatal stop at cycle %0d with at most %0d and %0d uncertain REF since reset, budget %0d",
                  fatal_cycle, most[0], most[1], budget));
  if (prior_sure[0] > budget || prior_sure[1] > budget)
    tb_log::error($sformatf(
                  "%0d and %0d uncertain REF since reset before the alert of cycle %0d, budget %0d, and no stop",
                  prior_sure[0], prior_sure[1], stop_sample, budget));
  if (budget_sre != 0) tb_log::error($sformatf("%0d SRE with PWR2.sr_en clear", budget_sre));
  if (late_before != 0)
    tb_log::error($sformatf("%0d late refreshes reported before the stop", late_before));
  empty = 0;
  for (int a = 0; a <= stop_alert; a++) begin
    bit hit;
    hit = 1'b0;
    foreach (budget_lost[i]) if (budget_lost[i].alert == a) hit = 1'b1;
    if (!hit) empty++;
  end

  // Status of the stop, and nothing more on the DFI
  reg_read(RegStatus, value);
  if (!value[3]) tb_log::error("STATUS.fatal clear after the refresh overrun");
  reg_read(RegIntStatus, value);
  if (!value[3] || !value[2])
    tb_log::error($sformatf("INT_STATUS %h, expected fatal and alert set", value));
  if (!irq) tb_log::error("irq_o fell with INT_ENABLE.fatal set");
  wait_cycles(2 * interval);
  commands = 0;
  foreach (u_mon.log_cmds[i]) if (u_mon.log_cmds[i].cycle > fatal_cycle + 4) commands++;
  if (commands != 0) tb_log::error($sformatf("%0d DFI commands after the fatal stop", commands));
  reg_read(RegAlertCnt, value);
  if (value + 1 < 32'(alert_falls.size()) || value > 32'(alert_falls.size()))
    tb_log::error($sformatf("ALERT_CNT %0d after %0d alerts", value, alert_falls.size()));
  if (u_phy.parity_error_count() != budget_hits)
    tb_log::error($sformatf("devices saw %0d parity errors, %0d were injected",
                            u_phy.parity_error_count(), budget_hits));
  for (int r = 0; r < 2; r++) begin
    $display("MEASURE rank %0d before the stop: device up to %0d pulled in and %0d postponed (limit %0d), %0d REF ahead of its grid at the stop",
             r, lead_most[r], lag_most[r], limit, device_lead(r) - 1);
    if (device_lead(r) - 1 > limit || device_lead(r) + limit < 0)
      tb_log::error($sformatf("rank %0d: device %0d REF ahead of its grid at the stop", r,
                              device_lead(r) - 1));
  end
  $display("MEASURE %0dx mode: %0d cycles in %0d phases, %0d parity errors on a command after a REF, %0d withdrawn, %0d alerts up to the stop without a REF in the window, %0d and %0d late refreshes reported after the stop",
           mode, fatal_cycle - started, phases, budget_hits, budget_misses, empty,
           u_phy.rank[0].late_taken, u_phy.rank[1].late_taken);

  // Reset under traffic
  alerts_before = alert_falls.size();
  pool_all(pages);
  random_pace(10, 70);
  alert_traffic_on = 1'b1;
  fork
    alert_random_traffic(4'b1111, 8);
  join_none
  wait_cycles(rng.range(50, 400));
  alert_traffic_on = 1'b0;
  #(Settle);
  rst_n = 1'b0;
  wait_cycles(2);
  model.reset();
  wait_cycles(10);
  u_mon.clear();
  u_phy.rank[0].late_allowed = 0;
  u_phy.rank[1].late_allowed = 0;
  #(Settle);
  rst_n = 1'b1;
  wait_cycles(2);
  alert_window = 12;
  reg_write(RegAlert, {20'h0, 4'd3, 8'd12});
  program_and_init(dram_cfg, ctrl);
  reg_read(RegStatus, value);
  if (value[3]) tb_log::error("STATUS.fatal set after reset");
  reg_read(RegIntStatus, value);
  if (value[3:2] != 2'b00) tb_log::error($sformatf("INT_STATUS %h after reset", value));
  watch_begin();
  elapsed_start = int'(elapsed_intervals(0));

  // Both ranks idle first, so each pulls in its full reach
  traffic.pages.delete();
  fill_pages(pages);
  wait_cycles((race_pull_in_limit() + 2) * (model.rfc_cycles + RaceStepCycles) + 2 * interval);
  for (int r = 0; r < 2; r++) begin
    $display("MEASURE rank %0d after reset: device %0d pulled in when idle (pull-in limit %0d)", r,
             u_phy.rank[r].pulled_in_max, race_pull_in_limit());
    if (u_phy.rank[r].pulled_in_max < race_pull_in_limit() - 1)
      tb_log::error($sformatf("rank %0d: %0d REF pulled in after reset, the reach is %0d", r,
                              u_phy.rank[r].pulled_in_max, race_pull_in_limit()));
  end

  // Each rank busy past the postpone limit, then traffic on both
  for (int r = 0; r < 2; r++) begin
    rank_traffic_on(pages, r);
    random_pace(10, 70);
    wait_cycles((limit + 4) * interval);
    alert_stop_traffic();
  end
  waited = 0;
  while (elapsed_intervals(0) < elapsed_start + BudgetAfterIntervals && waited < 8) begin
    pool_all(pages);
    random_pace(10, 70);
    run_random_for(4'b1111, rng.range(interval, 3 * interval), 6);
    wait_cycles(rng.range(50, 2 * interval));
    waited++;
  end
  $display("MEASURE %0dx mode after reset: %0d intervals of rank 0, %0d new alerts",
           mode, elapsed_intervals(0) - elapsed_start, alert_falls.size() - alerts_before);
  if (elapsed_intervals(0) < elapsed_start + BudgetAfterIntervals)
    tb_log::error($sformatf("%0d intervals after reset, %0d required",
                            elapsed_intervals(0) - elapsed_start, BudgetAfterIntervals));
  if (alert_falls.size() != alerts_before)
    tb_log::error($sformatf("%0d alerts after reset", alert_falls.size() - alerts_before));
  reg_expect(RegAlertCnt, 32'h0, "ALERT_CNT after reset");
  reg_read(RegStatus, value);
  if (value[3]) tb_log::error("STATUS.fatal set after reset and traffic");
  check_refresh_totals();
endtask
