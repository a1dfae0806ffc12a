// =============================================================================
// tb_tests_race.svh : maintenance commands against racing traffic
// =============================================================================

// =============================================================================
// Sweep bookkeeping
// =============================================================================

localparam int RaceWindow = 8;
localparam int RaceSlots = 2 * RaceWindow + 1;
localparam int RaceAims = 3;
localparam int RaceMinOffsets = 8;

// A fault of one check, set only by a plusarg in a run outside the suite
string race_fault = "";

string race_aim_names[RaceAims];
int race_seen[RaceAims][RaceSlots];
int race_far[RaceAims];
int race_withdrawn[RaceAims];
int race_rounds[RaceAims];

// Cycles between a REF and the command after it, beyond tRFC
localparam int RaceStepCycles = 16;

// SRE prediction, learned from the last REF before each SRE
longint race_ref_to_sre;
int race_lag;

function automatic bit race_fault_is(string name);
  return race_fault == name;
endfunction

// Least count a check accepts, raised past any reachable count by its fault
function automatic int race_least(int least, string fault);
  return race_fault_is(fault) ? 1 << 20 : least;
endfunction

function automatic void race_begin();
  void'($value$plusargs("RACE_FAULT=%s", race_fault));
  if (race_fault != "") $display("CONFIG testbench fault %s, this run must fail", race_fault);
  for (int aim = 0; aim < RaceAims; aim++) begin
    race_aim_names[aim] = "";
    foreach (race_seen[aim][k]) race_seen[aim][k] = 0;
    race_far[aim]       = 0;
    race_withdrawn[aim] = 0;
    race_rounds[aim]    = 0;
  end
  race_ref_to_sre = -1;
  race_lag        = 2;
  u_mon.log_cmds.delete();
  u_mon.log_on = 1'b1;
endfunction

function automatic int race_mode();
  int mode;
  if (!$value$plusargs("REF_MODE=%d", mode)) mode = 1;
  return mode;
endfunction

// Offset of the sweep for a round, cycle by cycle across the window
function automatic int race_offset(int round);
  return (round % RaceSlots) - RaceWindow;
endfunction

// First command of the kind from an index on that lies within three windows
// of the cycle, or -1
function automatic longint race_event_near(int rank, tb_cmd_e kind, int from, longint center);
  for (int k = from; k < watch_times[rank][kind].size(); k++) begin
    if (watch_times[rank][kind][k] < center - 3 * RaceWindow) continue;
    if (watch_times[rank][kind][k] > center + 3 * RaceWindow) return -1;
    return watch_times[rank][kind][k];
  end
  return -1;
endfunction

// Offset of the lead request's address handshake from the command
function automatic void race_note(int aim, longint lead_cycle, longint event_cycle);
  longint offset;
  race_rounds[aim]++;
  if (event_cycle < 0) begin
    race_withdrawn[aim]++;
    return;
  end
  offset = lead_cycle - event_cycle;
  if (offset < -RaceWindow || offset > RaceWindow) race_far[aim]++;
  else race_seen[aim][offset+RaceWindow]++;
endfunction

// Both sides of every swept command reached, and most offsets in between
function automatic void race_coverage(int aim, bit expect_withdrawn);
  int    distinct;
  int    needed;
  string text;
  distinct = 0;
  text     = "";
  foreach (race_seen[aim][k]) begin
    if (race_seen[aim][k] != 0) distinct++;
    text = {text, $sformatf(" %0d", race_seen[aim][k])};
  end
  needed = race_fault_is("sweep") ? RaceSlots + 1 : RaceMinOffsets;
  $display(
      "MEASURE %s: %0d rounds, lead AR at offsets -%0d to +%0d of the command:%s, %0d further away, %0d with the command withdrawn or moved",
      race_aim_names[aim], race_rounds[aim], RaceWindow, RaceWindow, text, race_far[aim],
      race_withdrawn[aim]);
  if (distinct < needed)
    tb_log::error($sformatf(
                  "%s: the lead request met the command at %0d offsets, %0d required",
                  race_aim_names[aim],
                  distinct,
                  needed
                  ));
  if (race_seen[aim][RaceWindow+1] + race_seen[aim][RaceWindow+2] < race_least(1, "sweep_near"))
    tb_log::error($sformatf(
                  "%s: no lead request one or two cycles after the command", race_aim_names[aim]));
  if (expect_withdrawn && race_withdrawn[aim] < race_least(1, "sweep_withdrawn"))
    tb_log::error(
        $sformatf(
        "%s: the traffic never came early enough to withdraw the command", race_aim_names[aim]));
endfunction

// =============================================================================
// Common steps
// =============================================================================

// Page of one rank
function automatic bit [29:0] race_page(int rank);
  bit [29:0] page;
  page = random_page();
  if (map.two_ranks) page = (page & ~30'h800) | (30'(rank) << 11);
  return page;
endfunction

// Lead read on port 0, which runs without gaps, then reads, full and partial
// writes on the other ports
task automatic race_burst(bit [29:0] pages[$], int count, output tb_axi_txn lead);
  tb_axi_txn        txn;
  bit        [29:0] line;
  int               port;

  lead = line_txn(1'b0, pages[0] + 30'(rng.below(64)), '0, '1, 8'h1);
  master[0].submit(lead);
  for (int k = 1; k < count; k++) begin
    line = pages[rng.below(pages.size())] + 30'(rng.below(64));
    port = 1 + rng.below(NumPorts - 1);
    case (rng.below(
        3
    ))
      0:       txn = line_txn(1'b1, line, rng.bits512(), partial_strobes(), 8'(rng.below(4)));
      1:       txn = line_txn(1'b1, line, rng.bits512(), '1, 8'(rng.below(4)));
      default: txn = line_txn(1'b0, line, '0, '1, 8'(rng.below(4)));
    endcase
    if (txn.write) begin
      txn.build_segments();
      if (model.write_blocked(txn)) continue;
    end
    master[port].submit(txn);
  end
endtask

task automatic race_until(longint cycle);
  while (longint'(tb_log::cycle) < cycle) @(posedge clk);
endtask

task automatic race_wait_addr(tb_axi_txn txn);
  while (txn.t_addr < 0) @(posedge clk);
endtask

// Cycles from the last B or R until every write is on the device, as the
// drain bound of the idle_drain test
function automatic int race_drain_cycles();
  return (dram_cfg.rcd + dram_cfg.cl + dram_cfg.cwl + dram_cfg.wr + dram_cfg.rp + dram_cfg.rcd +
          dram_cfg.cwl + 11) / 4 + 20 + model.rfc_cycles + 64;
endfunction

// The rank must be back in power-down or self-refresh within the limit
task automatic race_expect_sleep(int rank, bit self_refresh, int limit, string what);
  int waited;
  if (race_fault_is("sleep")) limit = 0;
  waited = 0;
  while (!(self_refresh ? u_phy.model.chan.in_sr[rank] : u_phy.model.chan.in_pd[rank]) &&
         waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (!(self_refresh ? u_phy.model.chan.in_sr[rank] : u_phy.model.chan.in_pd[rank]))
    tb_log::error($sformatf(
                  "%s: rank %0d not in %s %0d cycles after the traffic",
                  what,
                  rank,
                  self_refresh ? "self-refresh" : "power-down",
                  limit
                  ));
endtask

// Latest REF of the rank, taken as the phase of its refresh ticks
function automatic longint race_ref_anchor(int rank);
  int count;
  count = watch_times[rank][CmdRef].size();
  return (count == 0) ? -1 : watch_times[rank][CmdRef][count-1];
endfunction

// Next tick of the grid at least the margin ahead
function automatic longint race_next_tick(longint anchor, longint margin);
  longint interval;
  longint ticks;
  interval = refresh_interval_nck() / 4;
  ticks    = (longint'(tb_log::cycle) + margin - anchor + interval - 1) / interval;
  if (ticks < 1) ticks = 1;
  return anchor + ticks * interval;
endfunction

// REFs of the rank from the anchor on, against the ticks of its grid. Called
// half an interval past a tick after the rank was quiet for two intervals, so
// every postponed REF has been caught up.
task automatic race_check_ref_count(int rank, longint anchor);
  longint interval;
  longint target;
  longint expected;
  int     counted;

  interval = refresh_interval_nck() / 4;
  target   = race_next_tick(anchor, 2 * interval) + interval / 2;
  race_until(target);
  expected = (target - anchor) / interval + 1;
  if (race_fault_is("ref_count")) expected--;
  counted = 0;
  foreach (watch_times[rank][CmdRef][k]) if (watch_times[rank][CmdRef][k] >= anchor) counted++;
  $display("MEASURE rank %0d: %0d REF from cycle %0d to %0d, %0d ticks of %0d cycles", rank,
           counted, anchor, target, expected, interval);
  if (longint'(counted) != expected)
    tb_log::error(
        $sformatf(
        "rank %0d: %0d REF over %0d refresh ticks with pull-in clear", rank, counted, expected));
endtask

// =============================================================================
// Self-refresh entry
// =============================================================================

function automatic int race_pull_in_limit();
  case (dram_cfg.ref_mode)
    4:       return 28;
    2:       return 14;
    default: return 8;
  endcase
endfunction

// REF allowed between a wake and its SRE: the debt up to the postpone limit,
// the pull-in credit and the REF that make the count whole, plus one for
// every tick that falls while they run
function automatic int race_sre_refs();
  int step;
  int interval;
  int base;
  step     = model.rfc_cycles + RaceStepCycles;
  interval = int'(refresh_interval_nck() / 4);
  base     = refresh_limit() + race_pull_in_limit() + dram_cfg.ref_mode;
  return (base * interval + interval - step - 1) / (interval - step);
endfunction

// Cycles from the last traffic until the rank is back in self-refresh
function automatic int race_sre_limit(int sr_idle);
  return race_drain_cycles() + sr_idle + 32 + race_sre_refs() * (model.rfc_cycles + RaceStepCycles);
endfunction

// REF lead of the device over its grid
function automatic longint race_lead(int rank);
  return refresh_position(rank) - elapsed_intervals(rank) - 1;
endfunction

function automatic int race_refs_since_srx(int rank);
  longint srx;
  int     count;
  srx   = (watch_times[rank][CmdSrx].size() == 0) ? -1 : watch_times[rank][CmdSrx][$];
  count = 0;
  foreach (watch_times[rank][CmdRef][k]) if (watch_times[rank][CmdRef][k] > srx) count++;
  return count;
endfunction

// Delay from the last REF to the SRE
function automatic void race_learn_sre(int rank, int index);
  longint sre;
  longint last;
  sre  = watch_times[rank][CmdSre][index];
  last = -1;
  foreach (watch_times[rank][CmdRef][k])
  if (watch_times[rank][CmdRef][k] < sre) last = watch_times[rank][CmdRef][k];
  if (last < 0) return;
  race_ref_to_sre = sre - last;
endfunction

// Returns in the cycle a request must be sent to reach its AR the offset
// from the rank's next SRE, with the SRE predicted as center, or -1 past the
// limit. A REF is taken as the last one once the count since SRX is whole
// and the device is no longer behind its grid, because an idle rank pulls in
// only the REF that the entry requires.
task automatic race_aim_sre(int rank, int offset, int seen, int limit, output longint center);
  longint last;
  int     count;
  int     waited;
  bit     behind;
  bit     whole;
  last   = race_ref_anchor(rank);
  center = -1;
  waited = 0;
  forever begin
    if (watch_times[rank][CmdSre].size() > seen) begin
      race_learn_sre(rank, seen);
      center = watch_times[rank][CmdSre][seen];
      race_until(center + offset - race_lag);
      return;
    end
    count = watch_times[rank][CmdRef].size();
    if (count != 0 && watch_times[rank][CmdRef][count-1] != last) begin
      last   = watch_times[rank][CmdRef][count-1];
      center = -1;
      behind = (race_lead(rank) < -1);
      whole  = (race_refs_since_srx(rank) % dram_cfg.ref_mode == 0);
      if (race_ref_to_sre >= 0 && whole && !behind) center = last + race_ref_to_sre;
    end
    if (center >= 0 && longint'(tb_log::cycle) >= center + offset - race_lag) return;
    if (waited >= limit) return;
    @(posedge clk);
    waited++;
  end
endtask

// Burst whose lead AR is aimed at a cycle, keeping the AR delay up to date
task automatic race_burst_at(longint cycle, bit [29:0] pages[$], int count, output tb_axi_txn lead);
  longint sent;
  race_until(cycle - race_lag);
  sent = longint'(tb_log::cycle);
  race_burst(pages, count, lead);
  race_wait_addr(lead);
  race_lag = int'(lead.t_addr - sent);
endtask

// REF between each SRX and the next SRE, the gaps between them and the
// delay from the last one to the SRE
function automatic void race_sre_report(int rank);
  int     least;
  int     most;
  int     total;
  int     entries;
  int     count;
  longint previous;
  longint gap_max;
  longint delay_min;
  longint delay_max;
  longint srx;
  longint sre;
  least     = 1 << 20;
  most      = 0;
  total     = 0;
  entries   = 0;
  gap_max   = 0;
  delay_min = 1 << 30;
  delay_max = 0;
  for (int k = 1; k < watch_times[rank][CmdSre].size(); k++) begin
    sre = watch_times[rank][CmdSre][k];
    srx = -1;
    foreach (watch_times[rank][CmdSrx][j])
    if (watch_times[rank][CmdSrx][j] < sre) srx = watch_times[rank][CmdSrx][j];
    if (srx < 0) continue;
    count    = 0;
    previous = -1;
    foreach (watch_times[rank][CmdRef][j]) begin
      if (watch_times[rank][CmdRef][j] <= srx || watch_times[rank][CmdRef][j] >= sre) continue;
      if (previous >= 0 && watch_times[rank][CmdRef][j] - previous > gap_max)
        gap_max = watch_times[rank][CmdRef][j] - previous;
      previous = watch_times[rank][CmdRef][j];
      count++;
    end
    if (previous >= 0 && sre - previous < delay_min) delay_min = sre - previous;
    if (previous >= 0 && sre - previous > delay_max) delay_max = sre - previous;
    if (count < least) least = count;
    if (count > most) most = count;
    total += count;
    entries++;
  end
  if (entries == 0) return;
  $display(
      "MEASURE mode %0dx rank %0d: %0d to %0d REF per self-refresh entry (mean %0.1f, %0d entries, %0d allowed), REF to REF at most %0d cycles (tRFC %0d), last REF to SRE %0d to %0d cycles",
      dram_cfg.ref_mode, rank, least, most, real'(total) / entries, entries, race_sre_refs(), gap_max,
      model.rfc_cycles, delay_min, delay_max);
endfunction

// =============================================================================
// maint_race_pd
// =============================================================================

// Pull-in is clear, so every tick wakes the sleeping rank for one REF on a
// fixed grid. Rounds alternate between a burst timed against the PDE that
// follows a primer read and a burst timed against the REF of the next tick.
task automatic test_maint_race_pd();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [2] [$];
  bit           [29:0] all_pages[$];
  tb_axi_txn           primer;
  tb_axi_txn           lead;
  longint              anchor   [2];
  longint              delay    [2];
  longint              target;
  longint              found;
  int                  ranks;
  int                  pd_idle;
  int                  rounds;
  int                  rank;
  int                  aim;
  int                  offset;
  int                  seen;
  int                  limit;

  max_cycles       = 1_500_000;
  cfg              = maint_cfg(1, 3120, $test$plusargs("TWO_RANKS"));
  settings         = ctrl_defaults();
  settings.pull_in = 0;
  start(cfg, settings);
  watch_begin();
  race_begin();
  race_aim_names[0] = "PDE after a primer read";
  race_aim_names[1] = "REF of a tick in power-down";
  ranks = rank_count();
  for (int r = 0; r < ranks; r++) begin
    for (int k = 0; k < 2; k++) pages[r].push_back(race_page(r));
    foreach (pages[r][i]) all_pages.push_back(pages[r][i]);
  end
  fill_pages(all_pages);

  pd_idle = 16;
  set_power(pd_idle, 16'hFFFF, 1'b1, 1'b0);
  wait_quiet(50, 20000);
  wait_cycles(2 * int'(refresh_interval_nck() / 4));
  for (int r = 0; r < ranks; r++) begin
    anchor[r] = race_ref_anchor(r);
    delay[r]  = -1;
    if (anchor[r] < 0) tb_log::error($sformatf("rank %0d: no REF to set the tick grid", r));
  end
  random_pace(10, 60);
  master[0].set_pace(0, 100);
  limit  = race_drain_cycles() + pd_idle + 32;

  rounds = 4 * RaceSlots;
  for (int round = 0; round < rounds && anchor[0] >= 0; round++) begin
    rank   = rng.below(ranks);
    aim    = round % 2;
    offset = race_offset(round / 2);
    race_expect_sleep(rank, 1'b0, limit, $sformatf("round %0d", round));

    if (aim == 0) begin
      // Primer wakes the rank, the burst meets the PDE that follows
      seen   = watch_times[rank][CmdPde].size();
      primer = line_txn(1'b0, pages[rank][1] + 30'(rng.below(64)), '0, '1, 8'h0);
      master[0].submit(primer);
      race_wait_addr(primer);
      if (delay[rank] < 0) begin
        wait_txn(primer);
        race_expect_sleep(rank, 1'b0, limit, "calibration");
        if (watch_times[rank][CmdPde].size() > seen)
          delay[rank] = watch_times[rank][CmdPde][seen] - primer.t_addr;
        wait_idle();
        continue;
      end
      target = primer.t_addr + delay[rank] + offset;
      race_until(target);
      race_burst(pages[rank], rng.range(2, 8), lead);
      race_wait_addr(lead);
      wait_idle();
      found = race_event_near(rank, CmdPde, seen, primer.t_addr + delay[rank]);
      race_note(0, lead.t_addr, found);
      if (found >= 0 && found < lead.t_addr) delay[rank] = found - primer.t_addr;
    end else begin
      // Burst against the REF of the next tick
      seen   = watch_times[rank][CmdRef].size();
      target = race_next_tick(anchor[rank], 3 * RaceWindow);
      race_until(target + offset);
      race_burst(pages[rank], rng.range(2, 8), lead);
      race_wait_addr(lead);
      wait_idle();
      race_note(1, lead.t_addr, race_event_near(rank, CmdRef, seen, target));
    end
  end

  wait_idle();
  race_expect_sleep(0, 1'b0, limit, "end");
  for (int r = 0; r < ranks; r++) if (anchor[r] >= 0) race_check_ref_count(r, anchor[r]);
  race_coverage(0, 1'b1);
  race_coverage(1, 1'b0);
  for (int r = 0; r < ranks; r++)
    $display(
        "MEASURE rank %0d: %0d PDE, %0d PDX, %0d REF",
        r,
        watch_times[r][CmdPde].size(),
        watch_times[r][CmdPdx].size(),
        watch_times[r][CmdRef].size()
    );
  check_refresh_totals();
endtask

// =============================================================================
// maint_race_sr
// =============================================================================

// Rounds start with the rank in self-refresh. A primer read wakes it, and
// the burst is timed against the SRX of that wake or the SRE that follows.
task automatic test_maint_race_sr();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  bit           [29:0] pages   [$];
  tb_axi_txn           primer;
  tb_axi_txn           lead;
  tb_cmd_e             kind;
  longint              delay;
  longint              center;
  longint              found;
  int                  mode;
  int                  sr_idle;
  int                  rounds;
  int                  aim;
  int                  offset;
  int                  seen;
  int                  limit;
  int                  owed;

  max_cycles = 3_000_000;
  mode       = race_mode();
  cfg        = maint_cfg(mode, 3120, 1'b0);
  start(cfg, ctrl_defaults());
  watch_begin();
  race_begin();
  race_aim_names[0] = "SRE after a primer read";
  race_aim_names[1] = "SRX for a primer read";
  for (int k = 0; k < 2; k++) pages.push_back(race_page(0));
  fill_pages(pages);
  lowpower_begin(AckNormal);

  sr_idle = 32;
  set_power(16'hFFFF, sr_idle, 1'b0, 1'b1);
  random_pace(10, 60);
  master[0].set_pace(0, 100);
  limit  = race_sre_limit(sr_idle);
  delay  = -1;

  rounds = 4 * RaceSlots + 2;
  for (int round = 0; round < rounds; round++) begin
    aim    = round % 2;
    offset = race_offset(round / 2);
    kind   = (aim == 0) ? CmdSre : CmdSrx;
    race_expect_sleep(0, 1'b1, limit, $sformatf("round %0d", round));

    // The low-power handshake settles before the wake
    wait_cycles(alert_window + 40);
    seen   = watch_times[0][kind].size();
    primer = line_txn(1'b0, pages[1] + 30'(rng.below(64)), '0, '1, 8'h0);
    master[0].submit(primer);
    race_wait_addr(primer);

    if (aim == 0) begin
      // SRE from the last REF ahead of it
      race_aim_sre(0, offset, seen, limit, center);
      race_burst_at(tb_log::cycle + race_lag, pages, rng.range(2, 8), lead);
      wait_idle();
      found = (center < 0) ? -1 : race_event_near(0, CmdSre, seen, center);
      race_note(aim, lead.t_addr, found);
      continue;
    end

    // SRX from the primer's AR
    if (delay < 0) begin
      wait_txn(primer);
      race_expect_sleep(0, 1'b1, limit, "calibration");
      if (watch_times[0][kind].size() > seen) delay = watch_times[0][kind][seen] - primer.t_addr;
      wait_idle();
      continue;
    end
    center = primer.t_addr + delay;
    race_burst_at(center + offset, pages, rng.range(2, 8), lead);
    wait_idle();
    found = race_event_near(0, kind, seen, center);
    race_note(aim, lead.t_addr, found);
    if (found >= 0) delay = found - primer.t_addr;
  end

  // Wake the rank once more and keep it awake
  race_expect_sleep(0, 1'b1, limit, "end");
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  run_txn(0, line_txn(1'b0, pages[0] + 30'(rng.below(64)), '0, '1, 8'h0));
  wait_quiet(100, 40000);

  race_coverage(0, 1'b1);
  race_coverage(1, 1'b0);
  race_sre_report(0);
  owed = u_phy.extra_refresh_owed(0);
  $display(
      "MEASURE mode %0dx: %0d SRE, %0d SRX, %0d REF, first read %0d nCK after SRX (tXSDLL %0d), SRX during the handshake %0d, extra REF owed %0d",
      mode, watch_times[0][CmdSre].size(), watch_times[0][CmdSrx].size(),
      watch_times[0][CmdRef].size(), watch_srx_to_rd_min, dram_cfg.xsdll, watch_srx_in_lp, owed);
  if (watch_times[0][CmdSrx].size() != watch_times[0][CmdSre].size() + race_fault_is("sre_srx"))
    tb_log::error($sformatf(
                  "%0d SRE but %0d SRX after the last wake",
                  watch_times[0][CmdSre].size(),
                  watch_times[0][CmdSrx].size()
                  ));
  if (watch_srx_in_lp != int'(race_fault_is("srx_lp")))
    tb_log::error($sformatf(
                  "%0d SRX while the DFI low-power request or acknowledge was high", watch_srx_in_lp
                  ));
  if (watch_srx_to_rd_min < (race_fault_is("xsdll") ? watch_srx_to_rd_min + 1 : dram_cfg.xsdll - 4))
    tb_log::error($sformatf(
                  "read %0d nCK after SRX, tXSDLL %0d", watch_srx_to_rd_min, dram_cfg.xsdll));
  if (owed != int'(race_fault_is("extra_owed")))
    tb_log::error($sformatf("%0d extra REF owed at the end", owed));
  check_refresh_totals();
  lowpower_on = 1'b0;
  lp_ctrl_ack_held = 1'b0;
endtask

// =============================================================================
// maint_race_ref
// =============================================================================

// Once the credit is full, each tick of an idle rank is followed by one
// pulled-in REF on a fixed grid. A read on port 0, which never holds RREADY
// low, is sent at each offset around it.
task automatic test_maint_race_ref();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  bit           [29:0] pages    [2] [$];
  bit           [29:0] all_pages[$];
  tb_axi_txn           read;
  tb_axi_txn           lead;
  longint              anchor   [2];
  longint              target;
  longint              latency;
  longint              base;
  longint              worst;
  longint              bound;
  int                  ranks;
  int                  rank;
  int                  rounds;
  int                  refs;
  int                  met;
  int                  seen;

  max_cycles = 1_500_000;
  cfg        = maint_cfg(race_mode(), 1560 * race_mode(), $test$plusargs("TWO_RANKS"));
  start(cfg, ctrl_defaults());
  watch_begin();
  race_begin();
  race_aim_names[0] = "pulled-in REF of an idle rank";
  ranks = rank_count();
  for (int r = 0; r < ranks; r++) begin
    for (int k = 0; k < 2; k++) pages[r].push_back(race_page(r));
    foreach (pages[r][i]) all_pages.push_back(pages[r][i]);
  end
  fill_pages(all_pages);
  master[0].set_pace(0, 100);

  // Full credit, then the grid
  wait_quiet(50, 40000);
  wait_cycles(refresh_limit() * model.rfc_cycles + 2 * int'(refresh_interval_nck() / 4));
  for (int r = 0; r < ranks; r++) begin
    anchor[r] = race_ref_anchor(r);
    if (anchor[r] < 0) tb_log::error($sformatf("rank %0d: no REF to set the tick grid", r));
  end

  // Latency of a lone read half an interval from any tick
  base = 0;
  for (int k = 0; k < 8 && anchor[0] >= 0; k++) begin
    rank = k % ranks;
    race_until(race_next_tick(anchor[rank], 0) + refresh_interval_nck() / 8);
    read = line_txn(1'b0, pages[rank][0] + 30'(rng.below(64)), '0, '1, 8'h0);
    run_txn(0, read);
    if (read.t_done - read.t_addr > base) base = read.t_done - read.t_addr;
  end

  // Lone reads against the pull-in, so nothing else can delay them
  bound = base + model.rfc_cycles + RaceWindow;
  if (race_fault_is("latency")) bound = base;
  worst  = 0;
  met    = 0;
  rounds = 3 * RaceSlots;
  for (int round = 0; round < rounds && anchor[0] >= 0; round++) begin
    rank   = rng.below(ranks);
    seen   = watch_times[rank][CmdRef].size();
    target = race_next_tick(anchor[rank], 3 * RaceWindow);
    race_until(target + race_offset(round));
    race_burst(pages[rank], 1, lead);
    race_wait_addr(lead);
    wait_txn(lead);

    // At most the REF already issued when the read arrived
    refs = 0;
    foreach (watch_times[rank][CmdRef][k])
    if (watch_times[rank][CmdRef][k] >= lead.t_addr && watch_times[rank][CmdRef][k] <= lead.t_done)
      refs++;
    if (race_fault_is("ref_during_read")) refs++;
    latency = lead.t_done - lead.t_addr;
    if (latency > base + RaceWindow) met++;
    if (latency > worst) worst = latency;
    if (refs > 1)
      tb_log::error(
          $sformatf(
          "round %0d: %0d pulled-in REF of rank %0d while its read waited", round, refs, rank));
    if (latency > bound)
      tb_log::error(
          $sformatf(
          "round %0d: read of rank %0d took %0d cycles, bound %0d", round, rank, latency, bound));
    wait_idle();
    race_note(0, lead.t_addr, race_event_near(rank, CmdRef, seen, target));
  end

  wait_quiet(50, 40000);
  race_coverage(0, 1'b1);
  $display(
      "MEASURE lone read %0d cycles, read against a pull-in up to %0d cycles (bound %0d, tRFC %0d), %0d of %0d reads delayed by a REF",
      base, worst, bound, model.rfc_cycles, met, rounds);
  if (met < race_least(1, "delayed")) tb_log::error("no read was delayed by a pulled-in REF");
  check_refresh_totals();
endtask

// =============================================================================
// maint_race_alert
// =============================================================================

// Corrupted command and its cycle, found in the DFI log by the device clock
function automatic void race_corrupted(int index, output tb_cmd_e kind, output longint cycle);
  longint t;
  kind  = CmdDes;
  cycle = -1;
  if (index >= u_phy.model.corrupted_t.size()) return;
  t = u_phy.model.corrupted_t[index];
  for (int i = u_mon.log_cmds.size() - 1; i >= 0; i--) begin
    if (u_mon.log_cmds[i].cmd.t == t) begin
      kind  = u_mon.log_cmds[i].cmd.kind;
      cycle = u_mon.log_cmds[i].cycle;
      return;
    end
  end
endfunction

// Command of the kind on the DFI within three windows of the cycle, or -1.
// A corrupted command is not executed, so the device count misses it.
function automatic longint race_dfi_near(tb_cmd_e kind, longint center);
  for (int i = u_mon.log_cmds.size() - 1; i >= 0; i--) begin
    if (u_mon.log_cmds[i].cycle < center - 3 * RaceWindow) return -1;
    if (u_mon.log_cmds[i].cmd.kind == kind && u_mon.log_cmds[i].cycle <= center + 3 * RaceWindow)
      return u_mon.log_cmds[i].cycle;
  end
  return -1;
endfunction

// The parity error is armed for the first command at or after the offset
// from the predicted REF, PDE or SRE, and a burst for the rank is sent at
// another offset in the window, so it can meet the replay. PDE and PDX carry
// no chip select and no parity, so around a PDE the error lands on the PREA
// ahead of it or on the first command of the burst.
task automatic test_maint_race_alert();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages       [       $];
  bit           [29:0] lines       [       $];
  tb_axi_txn           primer;
  tb_axi_txn           lead;
  tb_cmd_e             kinds       [RaceAims] = '{CmdRef, CmdPde, CmdSre};
  tb_cmd_e             hit;
  longint              hit_cycle;
  longint              found;
  int                  hits        [RaceAims];
  int                  ahead       [RaceAims];
  int                  behind      [RaceAims];
  longint              anchor;
  longint              delay       [RaceAims];
  longint              center;
  longint              sample;
  int                  first_error;
  int                  alerts;
  int                  rounds;
  int                  aim;
  int                  offset;
  int                  seen;
  int                  limit;

  max_cycles       = 2_000_000;
  cfg              = maint_cfg(race_mode(), 3120, 1'b0);
  settings         = ctrl_defaults();
  settings.pull_in = 0;
  alert_start(cfg, settings);
  watch_begin();
  race_begin();
  race_aim_names[0] = "parity error at a REF";
  race_aim_names[1] = "parity error at a PDE";
  race_aim_names[2] = "parity error at an SRE";
  for (int k = 0; k < 2; k++) pages.push_back(race_page(0));
  page_lines(pages, lines);
  fill_pages(pages);
  wait_quiet(50, 20000);
  wait_cycles(2 * int'(refresh_interval_nck() / 4));
  anchor = race_ref_anchor(0);
  if (anchor < 0) tb_log::error("no REF to set the tick grid");
  random_pace(10, 60);
  master[0].set_pace(0, 100);
  limit       = race_sre_limit(32);
  alerts      = 0;
  first_error = u_phy.model.corrupted_t.size();
  foreach (delay[a]) delay[a] = -1;
  foreach (hits[a]) begin
    hits[a]   = 0;
    ahead[a]  = 0;
    behind[a] = 0;
  end

  rounds = RaceSlots + 1;
  for (int phase = 0; phase < RaceAims && anchor >= 0; phase++) begin
    aim = phase;
    case (aim)
      0:       set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
      1:       set_power(16, 16'hFFFF, 1'b1, 1'b0);
      default: set_power(16'hFFFF, 32, 1'b0, 1'b1);
    endcase
    for (int round = 0; round < rounds; round++) begin
      if (round == 0 && aim == 0) continue;
      offset = race_offset(round - 1);
      if (aim == 0) begin
        wait_idle();
        center = race_next_tick(anchor, 3 * RaceWindow);
        seen   = watch_times[0][CmdRef].size();
      end else begin
        race_expect_sleep(0, aim == 2, limit, $sformatf("%s round %0d", race_aim_names[aim], round
                          ));
        wait_cycles(alert_window + 40);
        seen   = watch_times[0][kinds[aim]].size();
        primer = line_txn(1'b0, pages[1] + 30'(rng.below(64)), '0, '1, 8'h0);
        master[0].submit(primer);
        race_wait_addr(primer);
        if (aim == 2) begin
          // SRE from the last REF ahead of it, before either offset comes
          race_aim_sre(0, -RaceWindow - 1, seen, limit, center);
          if (center < 0) begin
            wait_idle();
            continue;
          end
        end else begin
          if (delay[aim] < 0) begin
            wait_txn(primer);
            race_expect_sleep(0, 1'b0, limit, "calibration");
            if (watch_times[0][kinds[aim]].size() > seen)
              delay[aim] = watch_times[0][kinds[aim]][seen] - primer.t_addr;
            wait_idle();
            continue;
          end
          center = primer.t_addr + delay[aim];
        end
      end

      // Parity error and burst, each at an offset of the window
      u_phy.corrupt_parity_from(CmdAny, 4 * (center + offset));
      race_burst_at(center + race_offset(rng.below(RaceSlots)), pages, rng.range(2, 6), lead);
      wait_alert(alerts + 1, 20000, sample);
      if (sample < 0) break;
      alerts++;

      // Which command took the error, and on which side of the aimed one
      race_corrupted(first_error + alerts - 1, hit, hit_cycle);
      found = (aim == 1) ? race_event_near(0, CmdPde, seen, center) :
          race_dfi_near(kinds[aim], center);
      if (hit == kinds[aim]) hits[aim]++;
      if (found >= 0 && hit_cycle >= 0 && hit_cycle <= found && found - hit_cycle <= RaceWindow)
        ahead[aim]++;
      if (found >= 0 && hit_cycle > found) behind[aim]++;
      $display(
          "RESULT %s, offset %0d: %s corrupted in cycle %0d, aimed command in cycle %0d, alert in cycle %0d",
          race_aim_names[aim], offset, cmd_name(hit), hit_cycle, found, sample);
      wait_alert_count(alerts);
      recovery_wait_idle(20000);
    end
  end

  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  run_txn(0, line_txn(1'b0, pages[0] + 30'(rng.below(64)), '0, '1, 8'h0));
  wait_quiet(100, 40000);
  check_lines(lines);
  for (int a = 0; a < RaceAims; a++) begin
    $display(
        "MEASURE %s: the aimed command itself corrupted %0d times, a command at most %0d cycles ahead of it %0d times, one after it %0d times",
        race_aim_names[a], hits[a], RaceWindow, ahead[a], behind[a]);
    if (a != 1 && hits[a] < race_least(1, "alert_kind"))
      tb_log::error($sformatf("%s: the aimed command itself was never corrupted", race_aim_names[a]
                    ));
    if (ahead[a] < race_least(1, "alert_sides") || behind[a] < 1)
      tb_log::error($sformatf(
                    "%s: errors did not land on both sides of the command", race_aim_names[a]));
  end
  $display("MEASURE %0d alerts, extra REF owed %0d", alerts, u_phy.extra_refresh_owed(0));
  if (u_phy.extra_refresh_owed(0) != 0)
    tb_log::error($sformatf("%0d extra REF owed at the end", u_phy.extra_refresh_owed(0)));
  check_refresh_totals();
  check_alert_end(alerts, race_fault_is("alert_count") ? alerts + 1 : alerts);
endtask
