// =============================================================================
// tb_tests_pull_worst.svh : lost REF runs with self-refresh off
// =============================================================================

// =============================================================================
// Uncertain REF per rank
// =============================================================================

bit     worst_on;
bit     worst_trace;
int     worst_mode;
int     worst_limit;
int     worst_next;
int     worst_alert;
longint worst_fatal;
int     worst_lost  [2];
int     worst_sre   [2];
longint worst_over  [2];

function automatic void worst_begin(int mode);
  worst_mode  = mode;
  worst_limit = 8 * mode;
  worst_next  = 0;
  worst_alert = 0;
  worst_fatal = -1;
  worst_trace = $test$plusargs("WORST_TRACE");
  for (int r = 0; r < 2; r++) begin
    worst_lost[r] = 0;
    worst_sre[r]  = 0;
    worst_over[r] = -1;
  end
  worst_on = 1'b1;
endfunction

function automatic bit worst_in_lost_range(longint cycle);
  while (worst_alert < alert_falls.size() && alert_falls[worst_alert] + 2 < cycle) worst_alert++;
  return worst_alert < alert_falls.size() && alert_falls[worst_alert] + 2 - alert_window <= cycle;
endfunction

// Without self-refresh every lost REF adds one to the spare count, which
// nothing lowers until reset
function automatic void worst_take_ref(int r, longint cycle);
  bit lost;
  lost = worst_in_lost_range(cycle);
  if (worst_trace)
    $display(
        "TRACE rank %0d: REF at cycle %0d%s, %0d uncertain REF since reset",
        r,
        cycle,
        lost ? " lost" : "",
        worst_lost[r] + int'(lost)
    );
  if (!lost) return;

  worst_lost[r]++;
  if (worst_lost[r] >= 2 * worst_limit && worst_over[r] < 0) begin
    worst_over[r] = cycle;
    if (worst_fatal < 0)
      tb_log::error($sformatf(
                    "rank %0d: REF at cycle %0d is uncertain REF %0d since reset, limit %0d, and no fatal stop",
                    r,
                    cycle,
                    worst_lost[r],
                    2 * worst_limit - 1
                    ));
  end
endfunction

// PWR2.sr_en stays clear, so no rank may enter self-refresh
function automatic void worst_take_sre(int r, longint cycle);
  worst_sre[r]++;
  if (worst_trace) $display("TRACE rank %0d: SRE at cycle %0d", r, cycle);
  if (worst_sre[r] == 1)
    tb_log::error($sformatf("rank %0d: SRE at cycle %0d with PWR2.sr_en clear", r, cycle));
endfunction

// Far enough behind the monitor that every alert whose lost range covers a
// command is known, and the fatal stop of its mark has reached irq_o
function automatic void worst_step();
  longint upto;
  longint cycle;
  int     rank;
  if (irq && worst_fatal < 0) worst_fatal = longint'(tb_log::cycle);
  upto = longint'(tb_log::cycle) - alert_window - 16;
  while (worst_next < u_mon.log_cmds.size() && u_mon.log_cmds[worst_next].cycle <= upto) begin
    cycle = u_mon.log_cmds[worst_next].cycle;
    rank  = u_mon.log_cmds[worst_next].cmd.rank;
    case (u_mon.log_cmds[worst_next].cmd.kind)
      CmdRef:  worst_take_ref(rank, cycle);
      CmdSre:  worst_take_sre(rank, cycle);
      default: ;
    endcase
    worst_next++;
  end
endfunction

always @(negedge clk) if (worst_on && rst_n) worst_step();

// Traffic to one rank (0 or 1) or to both (2)
task automatic worst_traffic(bit [29:0] pages[$], int busy);
  alert_traffic_on = 1'b0;
  wait_cycles(2);
  if (busy < 2) begin
    rank_traffic_on(pages, busy);
    return;
  end
  pool_all(pages);
  alert_traffic_on = 1'b1;
  fork
    alert_random_traffic(4'b1111, 8);
  join_none
endtask

// =============================================================================
// alert_ref_pull_worst_1x, alert_ref_pull_worst_2x, alert_ref_pull_worst_4x
// =============================================================================

// Two ranks with pull-in on and self-refresh off. Phases of three to eight
// intervals keep rank 0, rank 1 or both busy, so an idle rank pulls in to
// its limit. Most REF are followed two to five cycles later by a parity
// error on a command of the other rank, so the device executes the REF and
// the controller counts it lost. Self-refresh never comes, so the spare
// count only grows, and the uncertain REF that takes it past twice the limit
// less one must bring the fatal stop, not an earlier one. The device models
// check both limits up to the stop. The interval is 780 cycles in every
// mode, which leaves a forced REF lost after its tick the time to be granted
// again before the next.
task automatic test_alert_ref_pull_worst(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages     [$];
  bit           [29:0] lines     [$];
  bit           [31:0] value;
  longint              started;
  longint              phase_end;
  longint              commands;
  int                  run;
  int                  target;
  int                  percent;
  int                  interval;
  int                  limit;
  int                  busy;
  int                  phases;
  int                  most;
  longint              over;
  bit                  reached;

  limit   = 8 * mode;
  target  = 2 * limit + limit / 2;
  run     = 600_000;
  percent = 90;
  void'($value$plusargs("LOST_TARGET=%d", target));
  void'($value$plusargs("RUN_CYCLES=%d", run));
  void'($value$plusargs("HIT_PCT=%d", percent));
  max_cycles = run + 200_000;
  cfg        = maint_cfg(mode, 3120 * mode, 1'b1);
  settings   = ctrl_defaults();
  own_start(cfg, settings, 12, mode);

  // Self-refresh moves the device grid, which the DFI count does not follow
  own_on   = 1'b0;
  interval = int'(own_interval);
  reg_read(RegPwr2, value);
  if (value[1]) tb_log::error("PWR2.sr_en set at its reset value");
  reg_read(RegRef, value);
  if (!value[3]) tb_log::error("REF.pull_in clear");
  reg_write(RegIntEnable, 32'h8);
  pick_rank_pages(3, pages);
  page_lines(pages, lines);
  fill_pages(pages);
  traffic.write_pct = 50;
  watch_begin();
  worst_begin(mode);

  own_hits      = 0;
  own_refs_seen = 0;
  own_hit_on    = 1'b1;
  fork
    own_hit_refs(percent, 300, 5);
  join_none

  // Phases until every rank has lost its target or the stop comes
  started = longint'(tb_log::cycle);
  phases  = 0;
  reached = 1'b0;
  while (!reached && worst_fatal < 0 && longint'(tb_log::cycle) < started + run) begin
    busy = rng.below(3);
    worst_traffic(pages, busy);
    phases++;
    phase_end = longint'(tb_log::cycle) + rng.range(3, 8) * interval;
    while (worst_fatal < 0 && longint'(tb_log::cycle) < phase_end) wait_cycles(16);
    reached = (worst_lost[0] >= target && worst_lost[1] >= target);
    $display("RESULT cycle %0d, phase %0d with %s busy: %0d and %0d REF lost, %0d and %0d SRE",
             tb_log::cycle, phases, busy == 2 ? "both ranks" : $sformatf("rank %0d", busy),
             worst_lost[0], worst_lost[1], worst_sre[0], worst_sre[1]);
  end
  own_hit_on       = 1'b0;
  alert_traffic_on = 1'b0;

  // A parity error still armed is withdrawn
  wait_cycles(alert_window + 24);
  if (u_phy.model.corrupt_queue.size() != 0) begin
    void'(u_phy.model.corrupt_queue.pop_back());
    own_hits--;
  end

  if (worst_fatal >= 0) begin
    // The stop needs a granted REF that took the spare count past 2L - 1
    most = 0;
    over = -1;
    for (int r = 0; r < 2; r++) begin
      if (worst_lost[r] > most) most = worst_lost[r];
      if (worst_over[r] >= 0 && (over < 0 || worst_over[r] < over)) over = worst_over[r];
    end
    $display(
        "MEASURE %0dx mode: fatal stop at cycle %0d with %0d and %0d uncertain REF since reset (limit %0d), %0d cycles after the REF past the limit",
        mode, worst_fatal, worst_lost[0], worst_lost[1], 2 * limit - 1,
        over < 0 ? -1 : worst_fatal - over);
    if (over < 0 || over >= worst_fatal)
      tb_log::error($sformatf(
                    "fatal stop at cycle %0d with at most %0d uncertain REF before it, limit %0d",
                    worst_fatal,
                    most,
                    2 * limit - 1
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
    wait_idle();
    wait_quiet(40, 20000);
    check_lines(lines);
    check_alert_end(alert_falls.size(), own_hits);
    tb_log::error($sformatf(
                  "no fatal stop in %0d cycles with %0d and %0d REF lost, the aim is %0d on a rank",
                  run,
                  worst_lost[0],
                  worst_lost[1],
                  2 * limit
                  ));
  end
  check_refresh_totals();

  for (int r = 0; r < 2; r++)
    $display(
        "MEASURE rank %0d: %0d REF lost (limit %0d), %0d SRE, device model up to %0d REF pulled in (limit %0d)",
        r,
        worst_lost[r],
        2 * limit - 1,
        worst_sre[r],
        u_phy.rank[r].pulled_in_max,
        limit
    );
  $display(
      "MEASURE %0dx mode: %0d cycles in %0d phases, %0d REF on the DFI, %0d followed by a parity error, %0d alerts",
      mode, longint'(tb_log::cycle) - started, phases, own_refs_seen, own_hits, alert_falls.size());
endtask
