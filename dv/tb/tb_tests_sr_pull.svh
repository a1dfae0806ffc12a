// =============================================================================
// tb_tests_sr_pull.svh : refresh credit kept up to self-refresh entry
// =============================================================================

// =============================================================================
// SRE sampler
// =============================================================================

localparam int SrPullRounds = 24;
localparam int SrPullMinEntries = 4;

bit sr_pull_on;
int sr_pull_seen    [2];
int sr_pull_entries [2];
int sr_pull_most    [2];
int sr_pull_total   [2];
int sr_pull_refs_min[2];
int sr_pull_refs_max[2];
int sr_pull_refs_sum[2];

// A pull-in is issued only when a tick uses its credit before self-refresh
// entry is due, so no debt is below zero by then. At the SRE the controller
// is ahead only by the REF that made the count whole, at most mode - 1 after
// a REF since SRX and mode after a wake without one. The device takes the
// first of them as the REF of its current interval. The controller ticks up
// to one interval ahead of the device grid (rank 1 by half an interval),
// which adds the REF of a tick the device has not reached. A settled SRE
// therefore finds at most mode REF pulled in on the device.
function automatic int sr_pull_allowed();
  return dram_cfg.ref_mode;
endfunction

function automatic void sr_pull_clear();
  for (int r = 0; r < 2; r++) begin
    sr_pull_seen[r]     = watch_times[r][CmdSre].size();
    sr_pull_entries[r]  = 0;
    sr_pull_most[r]     = -(1 << 20);
    sr_pull_total[r]    = 0;
    sr_pull_refs_min[r] = 1 << 20;
    sr_pull_refs_max[r] = 0;
    sr_pull_refs_sum[r] = 0;
  end
endfunction

// The device keeps its count and the intervals elapsed at the SRE until the
// SRX, so the lead at the SRE is read back while the rank sleeps. No alert
// is raised, so every SRE settles.
function automatic void sr_pull_step();
  int pulled;
  int refs;
  for (int r = 0; r < rank_count(); r++) begin
    if (watch_times[r][CmdSre].size() == sr_pull_seen[r]) continue;
    sr_pull_seen[r] = watch_times[r][CmdSre].size();
    if (!u_phy.model.chan.in_sr[r]) begin
      tb_log::error($sformatf("rank %0d left self-refresh before its SRE was sampled", r));
      continue;
    end
    pulled = int'(u_phy.rank[r].refs_done - u_phy.rank[r].sr_elapsed) - 1;
    refs   = race_refs_since_srx(r);
    sr_pull_entries[r]++;
    sr_pull_total[r] += pulled;
    sr_pull_refs_sum[r] += refs;
    if (pulled > sr_pull_most[r]) sr_pull_most[r] = pulled;
    if (refs < sr_pull_refs_min[r]) sr_pull_refs_min[r] = refs;
    if (refs > sr_pull_refs_max[r]) sr_pull_refs_max[r] = refs;
    if (pulled > sr_pull_allowed())
      tb_log::error($sformatf(
                    "rank %0d: SRE with %0d REF pulled in on the device after %0d REF since SRX, at most %0d allowed",
                    r, pulled, refs, sr_pull_allowed()));
  end
endfunction

always @(negedge clk) if (sr_pull_on) sr_pull_step();

function automatic void sr_pull_summary(string what);
  for (int r = 0; r < rank_count(); r++) begin
    $display(
        "RESULT mode %0dx rank %0d, sr_idle %s: %0d SRE, %0d to %0d REF per entry (mean %0.1f), up to %0d pulled in at the SRE (mean %0.1f, allowed %0d)",
        dram_cfg.ref_mode, r, what, sr_pull_entries[r], sr_pull_refs_min[r], sr_pull_refs_max[r],
        real'(sr_pull_refs_sum[r]) / (sr_pull_entries[r] > 0 ? sr_pull_entries[r] : 1),
        sr_pull_most[r], real'(sr_pull_total[r]) / (sr_pull_entries[r] > 0 ? sr_pull_entries[r] : 1),
        sr_pull_allowed());
    if (sr_pull_entries[r] < SrPullMinEntries)
      tb_log::error($sformatf("rank %0d, sr_idle %s: %0d SRE, %0d required", r, what,
                              sr_pull_entries[r], SrPullMinEntries));
  end
endfunction

// =============================================================================
// sr_pull_credit
// =============================================================================

// Two ranks with pull-in and self-refresh on take random bursts, to one rank
// or both, then idle gaps of random length. PWR.sr_idle is drawn below one
// refresh interval in the first half of the rounds and between two and four
// intervals in the second. +NO_PULL_IN clears REF.pull_in for a control run.
task automatic test_sr_pull_credit();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [2] [$];
  bit           [29:0] all_pages[$];
  bit           [29:0] pool     [$];
  string               phases   [2] = '{"below one interval", "of two to four intervals"};
  bit           [ 1:0] ranks;
  int                  interval;
  int                  sr_idle;
  int                  gap;

  max_cycles       = 1_000_000;
  cfg              = maint_cfg(race_mode(), 3120, 1'b1);
  settings         = ctrl_defaults();
  settings.pull_in = !$test$plusargs("NO_PULL_IN");
  start(cfg, settings);
  watch_begin();
  interval = int'(refresh_interval_nck() / 4);
  for (int r = 0; r < 2; r++) begin
    for (int k = 0; k < 2; k++) pages[r].push_back(race_page(r));
    foreach (pages[r][i]) all_pages.push_back(pages[r][i]);
  end
  fill_pages(all_pages);
  random_pace(10, 60);
  sr_pull_on = 1'b1;

  for (int phase = 0; phase < 2; phase++) begin
    sr_pull_clear();
    for (int round = 0; round < SrPullRounds; round++) begin
      sr_idle = (phase == 0) ? rng.range(interval / 4, interval - 1) :
          rng.range(2 * interval, 4 * interval);
      set_power(16'hFFFF, sr_idle, 1'b0, 1'b1);

      // Bursts to one rank or both
      ranks = 2'(rng.range(1, 3));
      pool.delete();
      for (int r = 0; r < 2; r++) if (ranks[r]) foreach (pages[r][i]) pool.push_back(pages[r][i]);
      pool_all(pool);
      run_random_for(4'b1111, rng.range(50, 400), 6);

      // A quarter of the gaps end before self-refresh is due, the others
      // leave the ranks asleep for up to two intervals of 1x
      if (rng.chance(25)) gap = rng.range(8, sr_idle);
      else gap = sr_idle + race_drain_cycles() + rng.range(0, 2 * int'(dram_cfg.refi / 4));
      wait_cycles(gap);
    end
    sr_pull_summary(phases[phase]);
  end

  // Wake both ranks and keep them awake
  sr_pull_on = 1'b0;
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  pool_all(all_pages);
  run_random_for(4'b1111, 200, 6);
  wait_cycles(2 * interval);
  for (int r = 0; r < 2; r++) race_sre_report(r);
  check_refresh_totals();
endtask
