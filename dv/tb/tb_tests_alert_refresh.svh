// =============================================================================
// tb_tests_alert_refresh.svh : device REF counts under repeated alerts
// =============================================================================

// =============================================================================
// Device REF count from the DFI
// =============================================================================

// The controller grid starts when STATUS.init_done rises. own_start brackets
// that cycle between two APB reads, and each bound is used where it cannot
// raise a false error: the early one for the lead, the late one for the lag.
bit     own_on;
longint own_t0_early;
longint own_t0_late;
longint own_interval;
int     own_limit;
int     own_shift;
int     own_postpone;
int     own_next;
int     own_errors_seen;
int     own_alerts_seen;
longint own_last_alert = -1;
longint own_irq;
longint own_refs            [2] [$];
longint own_error_t         [2] [$];
longint own_ignore_from     [2];
longint own_ignore_until    [2];
int     own_sure            [2];
int     own_credit          [2];
int     own_no_credit       [2];
int     own_maybe           [2];
int     own_ignored         [2];
int     own_fresh           [2];
int     own_pending         [2];
int     own_replays         [2];
int     own_lost            [2];
longint own_over            [2];
int     own_forced          [2];
int     own_ahead_max       [2];
int     own_behind_max      [2];
int     own_margin_min      [2];
int     own_debt_max        [2];
int     own_debt_min        [2];
bit     own_ahead_failed    [2];
bit     own_behind_failed   [2];
longint own_sre_cycle       [2];
longint own_sr_shift        [2];
int     own_sre_seen        [2];
int     own_srx_seen        [2];

// Intervals of the controller grid by cycle c, rank 1 half an interval early
function automatic longint own_ticks(int r, longint c, longint t0);
  longint offset;
  offset = (r == 0) ? own_interval : own_interval / 2;
  c      = c - own_sr_shift[r];
  if (c < t0 + offset) return 0;
  return (c - t0 - offset) / own_interval + 1;
endfunction

function automatic void own_begin(int mode);
  own_interval    = longint'(dram_cfg.refi / (4 * mode));
  own_limit       = 8 * mode;
  own_postpone    = 8 * mode;
  own_next        = 0;
  own_errors_seen = u_phy.model.corrupted_t.size();
  own_alerts_seen = alert_falls.size();
  own_irq         = -1;
  for (int r = 0; r < 2; r++) begin
    own_refs[r].delete();
    own_error_t[r].delete();
    own_ignore_from[r]   = -1;
    own_ignore_until[r]  = -1;
    own_sure[r]          = 0;
    own_credit[r]        = 0;
    own_no_credit[r]     = 0;
    own_maybe[r]         = 0;
    own_ignored[r]       = 0;
    own_fresh[r]         = 0;
    own_pending[r]       = 0;
    own_replays[r]       = 0;
    own_lost[r]          = 0;
    own_over[r]          = -1;
    own_forced[r]        = 0;
    own_ahead_max[r]     = 0;
    own_behind_max[r]    = 0;
    own_margin_min[r]    = own_limit;
    own_debt_max[r]      = 0;
    own_debt_min[r]      = 0;
    own_ahead_failed[r]  = 1'b0;
    own_behind_failed[r] = 1'b0;
    own_sre_cycle[r]     = -1;
    own_sr_shift[r]      = 0;
    own_sre_seen[r]      = u_phy.cmd_count(r, CmdSre);
    own_srx_seen[r]      = u_phy.cmd_count(r, CmdSrx);
  end
  own_on = 1'b1;
endfunction

// A parity error makes its device ignore the command and every command up
// to tPAR_ALERT_ON + tPAR_ALERT_PW(max) later, and the commands of the last
// tPAR_UNKNOWN before it may or may not have been executed.
function automatic void own_note_error(longint t);
  int r;
  r = -1;
  for (int i = u_mon.log_cmds.size() - 1; i >= 0 && r < 0; i--) begin
    if (u_mon.log_cmds[i].cmd.t == t) r = u_mon.log_cmds[i].cmd.rank;
    if (u_mon.log_cmds[i].cmd.t < t) break;
  end
  if (r < 0) begin
    tb_log::error($sformatf("corrupted command at %0d nCK not in the DFI log", t));
    return;
  end
  own_error_t[r].push_back(t);
  own_ignore_from[r]  = t;
  own_ignore_until[r] = t + dram_cfg.par_alert_on + dram_cfg.par_alert_pw_max;
endfunction

function automatic void own_take_ref(int r, longint cycle, longint t);
  longint debt;
  bit     uncertain;

  // Replay or a REF of the schedule
  if (own_pending[r] > 0 && own_last_alert >= 0 && cycle > own_last_alert + 2) begin
    own_pending[r]--;
    own_replays[r]++;
  end else begin
    debt = own_ticks(r, cycle, own_t0_late) - own_fresh[r];
    if (debt >= own_postpone) own_forced[r]++;
    own_fresh[r]++;
  end
  own_refs[r].push_back(cycle);
  if (own_refs[r].size() > 64) void'(own_refs[r].pop_front());

  // What the device made of it
  if (t >= own_ignore_from[r] && t < own_ignore_until[r]) begin
    own_ignored[r]++;
    return;
  end
  uncertain = 1'b0;
  foreach (own_error_t[r][i]) begin
    if (own_error_t[r][i] > t && own_error_t[r][i] - t <= dram_cfg.par_unknown) uncertain = 1'b1;
  end
  if (uncertain) begin
    own_maybe[r]++;
    return;
  end
  own_sure[r]++;

  // A REF past the pull-in limit earns the device no credit
  if (own_credit[r] < own_ticks(r, cycle, own_t0_early) + 1 + own_limit) own_credit[r]++;
  else own_no_credit[r]++;
endfunction

// The device stops its intervals in self-refresh and keeps both postponed
// and pulled-in refreshes, as the device model does
function automatic void own_leave_sr(int r, longint cycle);
  own_sr_shift[r] += cycle - own_sre_cycle[r];
  own_sre_cycle[r] = -1;
endfunction

// REF records of the rank in the lost cycles of an alert wait for replay.
// Each adds one to the spare count, and the one that takes it to 2L is kept.
function automatic void own_note_alert(longint sample);
  int lost;
  own_last_alert = sample;
  for (int r = 0; r < 2; r++) begin
    lost = 0;
    foreach (own_refs[r][i]) begin
      if (own_refs[r][i] >= sample + 2 - alert_window && own_refs[r][i] <= sample + 2) begin
        lost++;
        if (own_lost[r] + lost == 2 * own_limit && own_over[r] < 0) own_over[r] = own_refs[r][i];
      end
    end
    own_pending[r] += lost;
    own_lost[r] += lost;
  end
endfunction

// In interval k + 1 the device may have executed k + 1 + limit REF, and at
// the end of interval k it must hold credit for k - limit of them.
function automatic void own_check(longint cycle);
  longint ahead;
  longint behind;
  longint debt;
  longint early;
  longint late;
  for (int r = 0; r < rank_count(); r++) begin
    early  = own_ticks(r, cycle, own_t0_early);
    late   = own_ticks(r, cycle, own_t0_late);
    ahead  = own_sure[r] + own_maybe[r] - early - 1;
    behind = late - own_credit[r];
    if (ahead > own_ahead_max[r]) own_ahead_max[r] = int'(ahead);
    if (behind > own_behind_max[r]) own_behind_max[r] = int'(behind);
    if (own_limit - behind < own_margin_min[r]) own_margin_min[r] = int'(own_limit - behind);
    debt = late - own_fresh[r];
    if (debt > own_debt_max[r]) own_debt_max[r] = int'(debt);
    debt = early - own_fresh[r];
    if (debt < own_debt_min[r]) own_debt_min[r] = int'(debt);

    if (ahead > own_limit && !own_ahead_failed[r]) begin
      own_ahead_failed[r] = 1'b1;
      tb_log::error($sformatf(
                    "rank %0d: device %0d REF pulled in at cycle %0d, %0d to %0d REF in interval %0d, limit %0d",
                    r,
                    ahead,
                    cycle,
                    own_sure[r],
                    own_sure[r] + own_maybe[r],
                    early + 1,
                    own_limit
                    ));
    end
    if (behind > own_limit && !own_behind_failed[r]) begin
      own_behind_failed[r] = 1'b1;
      tb_log::error($sformatf(
                    "rank %0d: device %0d REF postponed at cycle %0d, %0d credited REF after %0d intervals, limit %0d",
                    r,
                    behind,
                    cycle,
                    own_credit[r],
                    late,
                    own_limit
                    ));
    end
  end
endfunction

// Four cycles behind the monitor, so every parity error within
// tPAR_UNKNOWN after a REF is already known when the REF is counted
function automatic void own_step();
  longint upto;
  upto = longint'(tb_log::cycle) - 4;
  if (irq && own_irq < 0) own_irq = longint'(tb_log::cycle);
  while (own_errors_seen < u_phy.model.corrupted_t.size()) begin
    own_note_error(u_phy.model.corrupted_t[own_errors_seen]);
    own_errors_seen++;
  end
  while (own_next < u_mon.log_cmds.size() && u_mon.log_cmds[own_next].cycle <= upto) begin
    if (u_mon.log_cmds[own_next].cmd.kind == CmdRef)
      own_take_ref(u_mon.log_cmds[own_next].cmd.rank, u_mon.log_cmds[own_next].cycle,
                   u_mon.log_cmds[own_next].cmd.t);

    own_next++;
  end
  for (int r = 0; r < rank_count(); r++) begin
    if (u_phy.cmd_count(r, CmdSre) > own_sre_seen[r]) begin
      own_sre_seen[r]  = u_phy.cmd_count(r, CmdSre);
      own_sre_cycle[r] = upto;
    end
    if (u_phy.cmd_count(r, CmdSrx) > own_srx_seen[r]) begin
      own_srx_seen[r] = u_phy.cmd_count(r, CmdSrx);
      if (own_sre_cycle[r] >= 0) own_leave_sr(r, upto);
    end
  end
  while (own_alerts_seen < alert_falls.size() && alert_falls[own_alerts_seen] + 2 <= upto) begin
    own_note_alert(alert_falls[own_alerts_seen]);
    own_alerts_seen++;
  end
  own_check(upto);
endfunction

always @(negedge clk) if (own_on && rst_n) own_step();

function automatic void own_report();
  longint counted;
  for (int r = 0; r < rank_count(); r++) begin
    counted = refresh_position(r);
    $display("MEASURE rank %0d: device at most %0d REF pulled in by the DFI count (limit %0d)", r,
             own_ahead_max[r], own_limit);
    $display(
        "MEASURE rank %0d: credited postpone margin at least %0d REF (%0d credited REF postponed at most, limit %0d)",
        r, own_margin_min[r], own_behind_max[r], own_limit);
    $display(
        "MEASURE rank %0d: %0d REF executed (%0d uncertain, %0d ignored), %0d without credit, %0d lost to alerts, %0d replays, %0d forced, controller debt %0d to %0d, device model count %0d",
        r, own_sure[r] + own_maybe[r], own_maybe[r], own_ignored[r], own_no_credit[r], own_lost[r],
        own_replays[r], own_forced[r], own_debt_min[r], own_debt_max[r], counted);
  end
endfunction

// =============================================================================
// Common steps
// =============================================================================

// As alert_start_window, with init_done polled at every APB read
task automatic own_start(tb_dram_cfg_t cfg, tb_ctrl_t settings, int window, int mode);
  tb_reg_t        regs  [$];
  bit      [31:0] data;
  bit      [31:0] value;
  longint         when;
  int             polls;

  alert_window = window;
  value        = {20'h0, 4'd3, 8'(window)};
  set_config(cfg, settings);
  reset_dut();
  wait_cycles(2);
  reg_write(RegAlert, value);
  reg_image(dram_cfg, ctrl, regs);
  foreach (regs[i]) reg_write(regs[i].offset, regs[i].value);
  alert_falls.delete();
  alert_writes_open.delete();
  u_mon.log_cmds.delete();
  u_mon.log_on = 1'b1;
  own_begin(mode);

  reg_write(RegCtrl, 32'h1);
  own_t0_early = longint'(tb_log::cycle);
  data         = '0;
  when         = -1;
  polls        = 0;
  while (!data[1] && polls < 100000) begin
    reg_read_at(RegStatus, data, when);
    if (!data[1]) own_t0_early = when;
    polls++;
  end
  if (!data[1]) begin
    tb_log::error("STATUS.init_done never set");
    finish_test();
  end
  own_t0_late = when + 4;
  own_t0_early--;

  // Testbench fault only, to show the postpone check fire
  own_shift = 0;
  void'($value$plusargs("REF_GRID_SHIFT=%d", own_shift));
  own_t0_early -= longint'(own_shift) * own_interval;
  own_t0_late -= longint'(own_shift) * own_interval;

  reg_expect(RegAlert, value, "ALERT after init");
  $display(
      "CONFIG tCK %0d ps, ALERT.window %0d, ranks %0d, refresh grid from cycle %0d to %0d, interval %0d cycles",
      cfg.tck_ps, window, 1 + cfg.two_ranks, own_t0_early, own_t0_late, own_interval);
  if (own_shift != 0) $display("CONFIG refresh grid shifted %0d intervals early", own_shift);
endtask

// Newest REF of the rank on the DFI after a cycle, -1 when none comes in time
task automatic own_wait_ref(int rank, longint after, int limit, output longint ref_cycle);
  int waited;
  waited    = 0;
  ref_cycle = last_logged(rank, CmdRef);
  while (ref_cycle <= after && waited < limit) begin
    @(negedge clk);
    #1;
    waited++;
    ref_cycle = last_logged(rank, CmdRef);
  end
  if (ref_cycle <= after) ref_cycle = -1;
endtask

// Status at the end, when recoveries may have failed and restarted
task automatic own_alert_end(int injected);
  bit [31:0] value;
  if (u_phy.parity_error_count() != injected)
    tb_log::error(
        $sformatf(
        "devices saw %0d parity errors, %0d were injected", u_phy.parity_error_count(), injected));
  reg_read(RegStatus, value);
  if (value[3]) tb_log::error("STATUS.fatal set");
  reg_read(RegAlertCnt, value);
  if (value == 0 || value > 32'(alert_falls.size()))
    tb_log::error($sformatf("ALERT_CNT %0d after %0d alerts", value, alert_falls.size()));
  reg_expect(RegEccUeCnt, 32'h0, "ECC_UE_CNT, lost lines must be dropped");
  reg_expect(RegEccCeCnt, 32'h0, "ECC_CE_CNT, lost lines must be dropped");
endtask

// =============================================================================
// alert_ref_twice_1x, alert_ref_twice_2x
// =============================================================================

// The idle rank pulls in its full credit while the other rank is busy. Its
// next REF, which comes at a tick, is followed three cycles later by a
// parity error on the next command, so the device executes the REF and the
// recovery replays it. Three cycles after the replay the next command
// carries a parity error again, up to +REF_LOSSES alerts on one REF.
task automatic test_alert_ref_twice(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages     [$];
  bit           [29:0] lines     [$];
  bit           [31:0] status;
  longint              ref_cycle;
  longint              sample;
  int                  target;
  int                  other;
  int                  losses;
  int                  rounds;
  int                  interval;
  int                  alerts;
  int                  lost;
  int                  best;
  int                  baseline;

  target = 0;
  losses = 3;
  rounds = 3;
  void'($value$plusargs("REF_RANK=%d", target));
  void'($value$plusargs("REF_LOSSES=%d", losses));
  void'($value$plusargs("REF_ROUNDS=%d", rounds));
  other      = 1 - target;

  max_cycles = 2_000_000;
  cfg        = maint_cfg(mode, 3120, 1'b1);
  settings   = ctrl_defaults();
  own_start(cfg, settings, 12, mode);
  interval = cfg.refi / mode / 4;
  pick_rank_pages(3, pages);
  page_lines(pages, lines);
  fill_pages(pages);
  traffic.write_pct = 50;
  watch_begin();

  // Full pull-in of the idle rank
  rank_traffic_on(pages, other);
  wait_ref_settled(target, model.rfc_cycles + 32, 40 * interval);
  wait_cycles(2 * interval);
  baseline = own_ahead_max[target];
  $display("RESULT rank %0d pulled in %0d REF before the first alert", target, baseline);

  alerts = 0;
  best   = 0;
  for (int round = 1; round <= rounds; round++) begin
    own_wait_ref(target, last_logged(target, CmdRef), (refresh_limit() + 4) * interval, ref_cycle);
    if (ref_cycle < 0) begin
      tb_log::error($sformatf(
                    "round %0d: no REF to rank %0d within the postpone limit plus four intervals",
                    round,
                    target
                    ));
      break;
    end

    // The same REF lost again after each replay
    lost = 0;
    for (int k = 0; k < losses; k++) begin
      u_phy.corrupt_parity_from(CmdAny, 4 * (ref_cycle + 3));
      wait_alert(alerts + 1, 4000, sample);
      if (sample < 0) break;
      alerts++;
      if (ref_cycle < sample + 2 - alert_window || ref_cycle > sample + 2) break;
      lost++;
      if (k + 1 == losses) break;
      own_wait_ref(target, sample + 2, 2000, ref_cycle);
      if (ref_cycle < 0) begin
        tb_log::error($sformatf("round %0d: the lost REF was not replayed", round));
        break;
      end
    end
    if (lost > best) best = lost;

    // Recoveries done, then the pull-in tops up again
    wait_cycles(1000);
    reg_read(RegStatus, status);
    if (status[3]) begin
      tb_log::error($sformatf("round %0d: fatal stop", round));
      break;
    end
    $display(
        "RESULT round %0d: REF of rank %0d lost %0d times in a row, device %0d REF pulled in by the DFI count",
        round, target, lost, own_sure[target] + own_maybe[target] - 1 - own_ticks(
        target, longint'(tb_log::cycle) - 4, own_t0_early));
    wait_cycles(2 * interval);
    wait_ref_settled(target, model.rfc_cycles + 32, 40 * interval);
  end

  // Idle past the postpone limit, so the lead has time to settle or grow
  // Two ranks in 2x mode leave no 200-cycle gap, so the end waits for 40
  wait_cycles((refresh_limit() + 4) * interval);
  alert_traffic_on = 1'b0;
  wait_cycles(2);
  wait_idle();
  wait_quiet(40, 20000);
  check_lines(lines);
  check_refresh_totals();
  own_alert_end(alerts);
  own_report();
  $display(
      "MEASURE %0dx mode, rank %0d: %0d alerts, one REF lost up to %0d times in a row (aimed at %0d), %0d pulled in before the first alert",
      mode, target, alerts, best, losses, baseline);
  if (best < 2) tb_log::error($sformatf("no REF of rank %0d was lost twice in a row", target));
endtask

// =============================================================================
// alert_ref_no_sr_1x, alert_ref_no_sr_2x
// =============================================================================

bit own_hit_on;
int own_hits;
int own_refs_seen;

// The given percentage of REF is followed two to four cycles later by a
// parity error on the next command. Replays and REFs within guard cycles of
// an alert are left alone, so every recovery completes. With a reach, the
// error is withdrawn when no command comes within that many cycles of the
// REF, because a later one would no longer lose the REF.
task automatic own_hit_refs(int percent, int guard = 400, int reach = 0);
  longint seen;
  longint ref_cycle;
  seen = u_mon.counts[CmdRef];
  while (own_hit_on) begin
    @(negedge clk);
    #1;
    if (u_mon.counts[CmdRef] == seen) continue;
    own_refs_seen += int'(u_mon.counts[CmdRef] - seen);
    seen = u_mon.counts[CmdRef];
    if (u_phy.model.corrupt_queue.size() != 0) continue;

    // A corrupted command whose alert has not fallen yet would make the
    // device ignore the next one
    if (own_hits > alert_falls.size()) continue;
    if (alert_falls.size() != 0 && longint'(tb_log::cycle) < alert_falls[$] + guard) continue;
    if (!rng.chance(percent)) continue;
    ref_cycle = last_ref_cycle();
    u_phy.corrupt_parity_from(CmdAny, 4 * (ref_cycle + rng.range(2, 4)));
    own_hits++;
    if (reach == 0) continue;

    while (longint'(tb_log::cycle) <= ref_cycle + reach) begin
      @(negedge clk);
      #1;
    end
    if (u_phy.model.corrupt_queue.size() != 0) begin
      void'(u_phy.model.corrupt_queue.pop_back());
      own_hits--;
    end
  end
endtask

// As run_random_for, cut short by irq_o
task automatic own_random_for(bit [NumPorts-1:0] ports, int cycles, int max_open);
  tb_axi_txn txn;
  for (int k = 0; k < cycles && !irq; k++) begin
    foreach (master[p]) begin
      if (ports[p] && master[p].outstanding() < max_open) begin
        txn = traffic.make(p);
        if (txn != null) master[p].submit(txn);
      end
    end
    @(posedge clk);
  end
  while (!irq && busy()) @(posedge clk);
endtask

task automatic own_wait_unless_irq(int cycles);
  for (int k = 0; k < cycles && !irq; k++) @(posedge clk);
endtask

// Random bursts with gaps on both ranks, self-refresh at its reset value
// (off), for +RUN_CYCLES cycles. Every lost REF adds one to the spare count,
// which nothing lowers until reset, so the lost REF that takes a rank to 2L
// must bring the fatal stop, and no stop may come before it.
task automatic test_alert_ref_no_sr(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  bit           [29:0] lines    [$];
  bit           [31:0] value;
  longint              started;
  longint              commands;
  longint              over;
  int                  run;
  int                  interval;
  int                  waited;

  run = 240_000;
  void'($value$plusargs("RUN_CYCLES=%d", run));
  max_cycles = run + 400_000;
  cfg        = maint_cfg(mode, 3120, 1'b1);
  settings   = ctrl_defaults();
  own_start(cfg, settings, 12, mode);
  interval = cfg.refi / mode / 4;
  reg_read(RegPwr2, value);
  if (value[1]) tb_log::error("PWR2.sr_en set at its reset value");
  reg_write(RegIntEnable, 32'h8);
  pick_rank_pages(3, pages);
  page_lines(pages, lines);
  fill_pages(pages);
  pool_all(pages);
  traffic.write_pct = 50;
  watch_begin();

  own_hits      = 0;
  own_refs_seen = 0;
  own_hit_on    = 1'b1;
  fork
    own_hit_refs(10);
  join_none
  started = longint'(tb_log::cycle);
  while (longint'(tb_log::cycle) < started + run && !irq) begin
    random_pace(10, 70);
    own_random_for(4'b1111, rng.range(100, 3 * interval), 6);
    own_wait_unless_irq(rng.range(50, 2 * interval));
  end
  own_hit_on = 1'b0;

  // A parity error still queued goes to the next REF of the schedule
  waited = 0;
  while (u_phy.model.corrupt_queue.size() != 0 && waited < 4 * interval && !irq) begin
    @(posedge clk);
    waited++;
  end
  if (u_phy.model.corrupt_queue.size() != 0) begin
    void'(u_phy.model.corrupt_queue.pop_back());
    own_hits--;
  end
  own_wait_unless_irq(1000);

  // Every alert before the stop counted
  if (own_irq >= 0) wait_cycles(alert_window + 24);
  over = -1;
  for (int r = 0; r < 2; r++)
    if (own_over[r] >= 0 && (over < 0 || own_over[r] < over)) over = own_over[r];
  if (own_irq >= 0) begin
    $display(
        "MEASURE %0dx mode: fatal stop at cycle %0d with %0d and %0d REF lost since reset (limit %0d), %0d cycles after the REF past the limit",
        mode, own_irq, own_lost[0], own_lost[1], 2 * own_limit - 1, over < 0 ? -1 : own_irq - over);
    if (over < 0 || over >= own_irq)
      tb_log::error($sformatf(
                    "fatal stop at cycle %0d with %0d and %0d REF lost before it, limit %0d",
                    own_irq,
                    own_lost[0],
                    own_lost[1],
                    2 * own_limit - 1
                    ));
    reg_read(RegStatus, value);
    if (!value[3]) tb_log::error("STATUS.fatal clear after irq_o");
    commands = u_mon.command_total();
    wait_cycles(200);
    if (u_mon.command_total() != commands)
      tb_log::error($sformatf(
                    "%0d DFI commands after the fatal stop", u_mon.command_total() - commands));
    if (u_phy.parity_error_count() != own_hits)
      tb_log::error(
          $sformatf(
          "devices saw %0d parity errors, %0d were injected", u_phy.parity_error_count(), own_hits
          ));
    foreach (master[p]) master[p].abandon();
  end else begin
    check_lines(lines);
    check_alert_end(alert_falls.size(), own_hits);
    if (over >= 0)
      tb_log::error($sformatf(
                    "no fatal stop after the REF at cycle %0d took the lost REF of a rank to %0d",
                    over,
                    2 * own_limit
                    ));
  end
  check_refresh_totals();
  own_report();
  for (int r = 0; r < 2; r++)
    if (u_phy.cmd_count(r, CmdSre) != 0)
      tb_log::error($sformatf(
                    "rank %0d: %0d SRE with PWR2.sr_en clear", r, u_phy.cmd_count(r, CmdSre)));
  $display(
      "MEASURE %0dx mode: %0d cycles, %0d REF on the DFI, %0d followed by a parity error, %0d alerts, %0d and %0d REF lost, %0d and %0d forced (postponed to the limit) on ranks 0 and 1",
      mode, longint'(tb_log::cycle) - started, own_refs_seen, own_hits, alert_falls.size(),
      own_lost[0], own_lost[1], own_forced[0], own_forced[1]);
  if (own_lost[0] + own_lost[1] == 0) tb_log::error("no REF was lost to an alert");
endtask

// =============================================================================
// alert_ref_storm_1x, alert_ref_storm_4x
// =============================================================================

// Cycle of the next REF to rank 0, or of the first sign of the stop, -1
// when neither comes before the cycle given
task automatic storm_wait_ref(longint after, longint deadline, output longint ref_cycle,
                              ref longint irq_cycle);
  ref_cycle = -1;
  while (longint'(tb_log::cycle) <= deadline) begin
    @(negedge clk);
    #1;
    if (irq && irq_cycle < 0) irq_cycle = longint'(tb_log::cycle);
    if (last_logged(0, CmdRef) > after) begin
      ref_cycle = last_logged(0, CmdRef);
      return;
    end
    if (irq_cycle >= 0) return;
  end
endtask

// Rank 0 is held busy, so each of its REF comes forced at the postpone limit
// right after a tick. From one such REF on, every REF of the rank carries a
// parity error, so its device ignores it, until the next tick. That tick
// takes the device one REF past the limit, and the controller must take its
// fatal stop there and issue nothing more. The device model reports the
// late refresh once, which the test expects. A storm of 2L lost REF before
// that tick passes the spare count of 2L - 1 instead, and the stop comes
// with the lost mark of the last of them. The device is then late only at
// the tick after the stop.
task automatic test_alert_ref_storm(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages      [$];
  bit           [31:0] value;
  longint              ref_cycle;
  longint              first_ref;
  longint              last_hit;
  longint              tick_early;
  longint              tick_late;
  longint              irq_cycle;
  longint              spare_hit;
  longint              commands;
  longint              debt;
  longint              executed;
  int                  interval;
  int                  limit;
  int                  storm;
  int                  attempts;
  int                  waited;
  bit                  forced;

  max_cycles = 600_000;
  cfg        = maint_cfg(mode, 12480, 1'b0);
  settings   = ctrl_defaults();
  own_start(cfg, settings, 12, mode);

  // Only the controller grid of own_start is used, the DFI count would
  // report the late device a second time
  own_on   = 1'b0;
  interval = int'(own_interval);
  limit    = refresh_limit();
  u_phy.rank[0].late_allowed = 1;
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  reg_write(RegIntEnable, 32'h8);
  pick_rank_pages(3, pages);
  fill_pages(pages);
  traffic.write_pct = 50;
  rank_traffic_on(pages, 0);
  wait_cycles((limit + 2) * interval);

  // A REF counts as forced when the controller grid had it owe the limit.
  // A gap in the traffic can let a REF go early, and the storm is then
  // stopped at its first REF and tried again.
  irq_cycle = -1;
  spare_hit = -1;
  forced    = 1'b0;
  attempts  = 0;
  first_ref = -1;
  storm     = 0;
  while (!forced && attempts < 6 && irq_cycle < 0) begin
    attempts++;
    ref_cycle = last_logged(0, CmdRef);
    storm_wait_ref(ref_cycle, longint'(tb_log::cycle) + 2 * interval, ref_cycle, irq_cycle);
    if (ref_cycle < 0) break;

    // The device counts a REF with a parity error until the error is known,
    // so the count is taken ahead of the REF that carries one
    wait_cycles(4);
    executed = refresh_position(0);
    u_phy.corrupt_parity_next(CmdRef, 0);
    storm_wait_ref(ref_cycle, longint'(tb_log::cycle) + 2 * interval, first_ref, irq_cycle);
    if (first_ref < 0) break;
    storm++;
    if (storm == 2 * limit) spare_hit = first_ref;
    debt   = own_ticks(0, first_ref, own_t0_late) - executed;
    forced = (debt == limit);
    $display(
        "RESULT attempt %0d: REF of rank 0 at cycle %0d with %0d owed on the controller grid%s",
        attempts, first_ref, debt, forced ? ", the storm starts" : "");
    if (!forced) wait_cycles(model.rfc_cycles + 400);
  end
  if (!forced) begin
    tb_log::error($sformatf("no forced REF of rank 0 in %0d attempts", attempts));
    alert_traffic_on = 1'b0;
    foreach (master[p]) master[p].drop_all();
    return;
  end

  // Every later REF is hit as well, up to the tick after the first
  tick_early = own_t0_early + (own_ticks(0, first_ref, own_t0_late) + 1) * own_interval;
  tick_late  = own_t0_late + (own_ticks(0, first_ref, own_t0_late) + 1) * own_interval;
  last_hit   = first_ref;
  while (irq_cycle < 0 && longint'(tb_log::cycle) <= tick_late) begin
    u_phy.corrupt_parity_next(CmdRef, 0);
    storm_wait_ref(last_hit, tick_late, ref_cycle, irq_cycle);
    if (ref_cycle < 0) break;
    last_hit = ref_cycle;
    storm++;
    if (storm == 2 * limit) spare_hit = ref_cycle;
  end

  // A REF picked just before the stop can still reach the DFI and take the
  // parity error armed for it
  for (int k = 0; k < 8; k++) begin
    @(negedge clk);
    #1;
    if (irq && irq_cycle < 0) irq_cycle = longint'(tb_log::cycle);
  end
  if (last_logged(0, CmdRef) > last_hit) storm++;
  if (u_phy.model.corrupt_queue.size() != 0) void'(u_phy.model.corrupt_queue.pop_back());

  // The stop must follow the tick within the window of a REF lost across it
  waited = 0;
  while (irq_cycle < 0 && waited < 2 * interval) begin
    @(negedge clk);
    #1;
    if (irq) irq_cycle = longint'(tb_log::cycle);
    waited++;
  end
  $display(
      "MEASURE %0dx mode: %0d REF of rank 0 hit from cycle %0d, tick at %0d to %0d, irq_o at %0d",
      mode, storm, first_ref, tick_early, tick_late, irq_cycle);
  if (spare_hit >= 0 && irq_cycle >= 0 && irq_cycle < tick_early) begin
    $display("MEASURE %0dx mode: spare count overrun at REF %0d of cycle %0d, irq_o %0d later",
             mode, 2 * limit, spare_hit, irq_cycle - spare_hit);
    if (irq_cycle < spare_hit || irq_cycle > spare_hit + 300)
      tb_log::error($sformatf(
                    "irq_o rose at cycle %0d, the lost REF that passes the spare count was at %0d",
                    irq_cycle,
                    spare_hit
                    ));
  end else if (irq_cycle < 0) tb_log::error("no fatal stop after the refresh overrun");
  else if (irq_cycle < tick_early || irq_cycle > tick_late + 20)
    tb_log::error($sformatf(
                  "irq_o rose at cycle %0d, the overrun tick lies at %0d to %0d",
                  irq_cycle,
                  tick_early,
                  tick_late
                  ));

  // Nothing more on the DFI once the stop shows
  wait_cycles(4);
  commands = u_mon.command_total();
  wait_cycles(2 * interval);
  if (u_mon.command_total() != commands)
    tb_log::error($sformatf(
                  "%0d DFI commands after the fatal stop", u_mon.command_total() - commands));
  reg_read(RegStatus, value);
  if (!value[3]) tb_log::error("STATUS.fatal clear after the refresh overrun");
  reg_read(RegIntStatus, value);
  if (!value[3]) tb_log::error($sformatf("INT_STATUS %h without fatal", value));

  // The late refresh of that tick, once
  $display("MEASURE rank 0: device %0d REF behind after %0d intervals, %0d late refresh reported",
           elapsed_intervals(0) - refresh_position(0), elapsed_intervals(0),
           u_phy.rank[0].late_taken);
  if (u_phy.rank[0].late_taken != 1)
    tb_log::error(
        $sformatf(
        "device model reported %0d late refreshes of rank 0, expected one", u_phy.rank[0].late_taken
        ));
  if (u_phy.parity_error_count() != alert_falls.size())
    tb_log::error($sformatf(
                  "devices saw %0d parity errors for %0d alerts",
                  u_phy.parity_error_count(),
                  alert_falls.size()
                  ));
  if (alert_falls.size() != storm)
    tb_log::error($sformatf("%0d alerts for %0d REF hit", alert_falls.size(), storm));

  // A recovery cut short by the stop is not counted
  reg_read(RegAlertCnt, value);
  if (value + 1 < 32'(storm) || value > 32'(storm))
    tb_log::error($sformatf("ALERT_CNT %0d after %0d alerts", value, storm));
  reg_expect(RegEccUeCnt, 32'h0, "ECC_UE_CNT, lost lines must be dropped");
  reg_expect(RegEccCeCnt, 32'h0, "ECC_CE_CNT, lost lines must be dropped");

  alert_traffic_on = 1'b0;
  wait_cycles(2);
  foreach (master[p]) begin
    $display("RESULT port %0d: %0d reads and %0d writes left at the fatal stop", p,
             master[p].reads_open, master[p].writes_open);
    master[p].abandon();
  end
endtask

// =============================================================================
// ref_enable_locked
// =============================================================================

// REF is locked from CTRL.init_start on, so a write that clears REF.enable
// after init must complete with pslverr and leave refresh running.
task automatic test_ref_enable_locked();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [31:0] status;
  bit           [31:0] ref_value;
  int                  refs      [2];
  int                  interval;

  cfg      = maint_cfg(1, 3120, 1'b1);
  settings = ctrl_defaults();
  start(cfg, settings);
  interval = cfg.refi / 4;
  watch_begin();
  wait_cycles(2 * interval);

  reg_read(RegStatus, status);
  if (!status[2]) tb_log::error("STATUS.locked clear after init");
  reg_read(RegRef, ref_value);
  if (!ref_value[0]) tb_log::error("REF.enable clear after init");
  foreach (refs[r]) refs[r] = refreshes_done(r);

  reg_write(RegRef, ref_value & ~32'h1, 1'b1);
  reg_expect(RegRef, ref_value, "REF after a write that clears enable");
  reg_write(RegRef, ref_value & ~32'h9, 1'b1);
  reg_expect(RegRef, ref_value, "REF after a write that clears enable and pull_in");

  wait_cycles(6 * interval);
  for (int r = 0; r < 2; r++) begin
    $display("MEASURE rank %0d: %0d REF in the six intervals after the refused writes", r,
             refreshes_done(r) - refs[r]);
    if (refreshes_done(r) - refs[r] < 5)
      tb_log::error($sformatf(
                    "rank %0d: %0d REF in six intervals after the writes to REF",
                    r,
                    refreshes_done(
                        r
                    ) - refs[r]
                    ));
  end
  check_refresh_totals();
endtask
