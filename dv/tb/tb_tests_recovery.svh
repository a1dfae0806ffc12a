// =============================================================================
// tb_tests_recovery.svh : alert recovery against refresh, window and MR5
// =============================================================================

// =============================================================================
// Common steps
// =============================================================================

// Cycle of the newest REF on the DFI, or -1
function automatic longint last_ref_cycle();
  for (int i = u_mon.log_cmds.size() - 1; i >= 0; i--)
    if (u_mon.log_cmds[i].cmd.kind == CmdRef) return u_mon.log_cmds[i].cycle;
  return -1;
endfunction

// Stops the test when requests are still open after the limit
task automatic recovery_wait_idle(int limit);
  int waited;
  int reads;
  int writes;
  waited = 0;
  while (busy() && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (!busy()) return;
  reads  = 0;
  writes = 0;
  foreach (master[p]) begin
    reads += master[p].reads_open;
    writes += master[p].writes_open;
  end
  tb_log::error($sformatf("%0d reads and %0d writes still open %0d cycles after the recovery",
                          reads, writes, limit));
  finish_test();
endtask

// Whole-line reads and writes to the pages. A line that was never written is
// written first.
task automatic recovery_burst(bit [29:0] pages[$], int count);
  tb_axi_txn txn;
  bit [29:0] line;
  int        port;
  for (int k = 0; k < count; k++) begin
    line = pages[rng.below(pages.size())] + 30'(rng.below(64));
    port = rng.below(NumPorts);
    if (rng.chance(50) || !model.known(line)) begin
      txn = line_txn(1'b1, line, rng.bits512(), '1, 8'h0);
      txn.build_segments();
      txn.port = port;
      if (model.write_blocked(txn)) continue;
    end else begin
      txn = line_txn(1'b0, line, '0, '1, 8'(1 + rng.below(3)));
    end
    while (master[port].outstanding() >= 12) @(posedge clk);
    master[port].submit(txn);
  end
endtask

// =============================================================================
// alert_ref_1x, alert_ref_2x
// =============================================================================

// The first round fails a REF of the pull-in that follows initialization.
// Later rounds fail the PREA that opens a refresh, the REF itself or the
// first command after the REF, which the other rank takes inside tRFC.
// Reads and writes for the refreshed rank are queued throughout.
task automatic test_alert_refresh(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages     [$];
  bit           [29:0] lines     [$];
  string               aims      [3] = '{"PREA ahead of a REF", "REF", "command inside tRFC"};
  int                  aim_count [3];
  int                  rounds;
  int                  alerts;
  int                  aim;
  int                  waited;
  bit                  armed;
  longint              refs;
  longint              ref_cycle;
  longint              sample;

  max_cycles    = 500_000;
  cfg           = maint_cfg(mode, 1560, 1'b1);
  settings      = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.page_policy1 = 0;
  alert_start(cfg, settings);
  watch_begin();
  pick_rank_pages(2, pages);
  page_lines(pages, lines);
  foreach (lines[i]) place_line(lines[i]);
  foreach (master[p]) master[p].set_pace(0, 100);
  foreach (aim_count[a]) aim_count[a] = 0;

  // Pull-in after initialization
  alerts = 0;
  u_phy.corrupt_parity_next(CmdRef, rng.below(3));
  fork
    recovery_burst(pages, 48);
  join_none
  wait_alert(1, 4000, sample);
  if (sample >= 0) begin
    alerts = 1;
    wait_alert_count(alerts);
    recovery_wait_idle(20000);
  end
  fill_pages(pages);

  rounds = 9;
  for (int round = 0; round < rounds && sample >= 0; round++) begin
    aim = round % 3;
    wait_cycles(rng.range(20, 200));
    case (aim)
      0: u_phy.corrupt_parity_next(CmdPrea, 0);
      1: u_phy.corrupt_parity_next(CmdRef, 0);
      default: ;
    endcase

    // Bursts with gaps, so the ranks go quiet long enough to refresh
    refs   = u_mon.counts[CmdRef];
    armed  = 1'b0;
    waited = 0;
    while (alert_falls.size() == alerts && waited < 40) begin
      recovery_burst(pages, rng.range(4, 24));
      if (aim == 2 && !armed && u_mon.counts[CmdRef] != refs) begin
        ref_cycle = last_ref_cycle();
        u_phy.corrupt_parity_from(CmdAny, 4 * ref_cycle + 4 * rng.range(1, 4));
        armed = 1'b1;
      end
      wait_cycles(rng.range(10, 80));
      waited++;
    end
    wait_alert(alerts + 1, 4000, sample);
    if (sample < 0) break;
    alerts++;
    aim_count[aim]++;
    $display("RESULT round %0d, parity error on the %s, alert in cycle %0d", round, aims[aim],
             sample);
    wait_alert_count(alerts);
    recovery_wait_idle(20000);
  end

  wait_quiet(40, 20000);
  check_lines(lines);
  check_refresh_totals();
  check_alert_end(alerts, alerts);
  $display("MEASURE refresh mode %0dx: %0d recoveries (pull-in 1, PREA %0d, REF %0d, tRFC %0d)",
           mode, alerts, aim_count[0], aim_count[1], aim_count[2]);
endtask

// =============================================================================
// alert_window_min, alert_window_mid, alert_window_max
// =============================================================================

localparam int AlertWindowMax = 18;

// Writes outside the range are refused and leave the field as it was
task automatic check_window_range();
  int        refused  [4] = '{0, 1, AlertWindowMax + 1, 255};
  int        accepted [2] = '{2, AlertWindowMax};
  bit [31:0] value;
  reg_expect(RegAlert, 32'h0000_030A, "ALERT at reset");
  foreach (refused[i]) begin
    reg_write(RegAlert, {20'h0, 4'd3, 8'(refused[i])}, 1'b1);
    reg_read(RegAlert, value);
    if (value[7:0] != 8'd10)
      tb_log::error($sformatf("ALERT.window %0d written outside the range reads %0d", refused[i],
                              value[7:0]));
  end
  foreach (accepted[i]) begin
    reg_write(RegAlert, {20'h0, 4'd3, 8'(accepted[i])});
    reg_expect(RegAlert, {20'h0, 4'd3, 8'(accepted[i])}, "ALERT.window at a range limit");
  end
endtask

task automatic test_alert_window(string which);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  bit           [29:0] lines    [$];
  tb_cmd_e             kinds    [4] = '{CmdRd, CmdWr, CmdAct, CmdPre};
  int                  window;
  int                  alerts;
  longint              sample;

  max_cycles            = 400_000;
  cfg                   = ddr4_3200();
  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.page_policy1 = 0;
  case (which)
    "min":   window = alert_window_for(cfg);
    "mid":   window = (alert_window_for(cfg) + AlertWindowMax) / 2;
    default: window = AlertWindowMax;
  endcase

  set_config(cfg, settings);
  reset_dut();
  wait_cycles(2);
  check_window_range();
  alert_start_window(cfg, settings, window);
  alert_pool(pages);
  page_lines(pages, lines);

  random_pace(30, 40);
  alert_traffic_on = 1'b1;
  fork
    alert_random_traffic(4'b1111, 8);
  join_none

  alerts = 0;
  for (int i = 0; i < 6; i++) begin
    wait_cycles(rng.range(300, 1200));
    u_phy.corrupt_parity_next(kinds[i%4], rng.below(4));
    wait_alert(i + 1, 20000, sample);
    if (sample < 0) break;
    alerts++;
    wait_alert_count(alerts);
    check_alert_log(sample, 1, 2'b01);
  end

  alert_stop_traffic();
  check_lines(lines);
  check_alert_end(alerts, alerts);
  $display("MEASURE ALERT.window %0d: %0d recoveries", window, alerts);
endtask

// =============================================================================
// alert_mr5_rank
// =============================================================================

// A per-rank MRS changes RTT_PARK (A8:A6) of rank 1 only. A recovery that
// touches both ranks must leave each rank with its own MR5.
task automatic test_alert_mr5_rank();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  tb_mr_set_t          initial_mr;
  tb_mrs_t             mrs;
  bit           [29:0] pages      [$];
  bit           [29:0] lines      [$];
  bit           [17:0] expected   [2];
  int                  busy_seen;
  bit           [31:0] log_value;
  bit           [ 1:0] touched;
  longint              sample;

  max_cycles            = 300_000;
  cfg                   = ddr4_3200();
  cfg.two_ranks         = 1;
  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.page_policy1 = 0;
  alert_start(cfg, settings);
  initial_mr = mr_values(cfg);
  pick_rank_pages(2, pages);
  page_lines(pages, lines);
  fill_pages(pages);
  wait_quiet(100);

  busy_seen = 0;
  touched   = '0;
  mrs       = '{5, (initial_mr[5] & ~18'h001C0) | 18'h000C0, 2'b10};
  for (int r = 0; r < 2; r++) for (int k = 0; k < 7; k++) mrs_expected[r][k] = initial_mr[k];
  run_mrs(mrs, 1'b0, busy_seen);
  expected[0] = mrs_expected[0][5];
  expected[1] = mrs_expected[1][5];
  if (u_phy.rank[1].mr[5] !== expected[1])
    tb_log::error($sformatf("rank 1 holds MR5 %05h after the per-rank MRS, expected %05h",
                            u_phy.rank[1].mr[5], expected[1]));

  // Traffic to both ranks, then a parity error on a CAS
  foreach (master[p]) master[p].set_pace(0, 100);
  for (int round = 0; round < 3; round++) begin
    u_phy.corrupt_parity_next(round == 1 ? CmdWr : CmdRd, rng.below(4));
    fork
      recovery_burst(pages, 64);
    join_none
    wait_alert(round + 1, 20000, sample);
    if (sample < 0) break;
    wait_alert_count(round + 1);
    recovery_wait_idle(20000);
    check_alert_log(sample, 1, 2'b11);
    reg_read(RegAlertLog, log_value);
    touched |= log_value[9:8];
    for (int r = 0; r < 2; r++)
      if (u_phy.rank[r].mr[5] !== expected[r])
        tb_log::error($sformatf("rank %0d holds MR5 %05h after recovery %0d, expected %05h", r,
                                u_phy.rank[r].mr[5], round + 1, expected[r]));
  end

  if (!touched[1]) tb_log::error("no recovery touched rank 1");

  wait_quiet(200);
  check_lines(lines);
  check_alert_end(alert_falls.size(), alert_falls.size());
  $display("MEASURE MR5 after %0d recoveries: rank 0 %05h, rank 1 %05h", alert_falls.size(),
           u_phy.rank[0].mr[5], u_phy.rank[1].mr[5]);
endtask

// =============================================================================
// alert_urgent
// =============================================================================

// DFI commands from the alert before an urgent read to its last R beat
function automatic void show_recovery_path(tb_axi_txn read);
  tb_daddr_t where;
  longint    fall;
  longint    cycle;
  tb_cmd_t   cmd;
  where = map.decode(read.addr[35:6]);
  fall  = -1;
  foreach (alert_falls[a]) if (alert_falls[a] <= read.t_done) fall = alert_falls[a];
  $display("RESULT worst urgent read %s: AR in cycle %0d, alert sample %0d, last R %0d",
           map.text(read.addr[35:6]), read.t_addr, fall, read.t_done);
  foreach (u_mon.log_cmds[i]) begin
    cycle = u_mon.log_cmds[i].cycle;
    cmd   = u_mon.log_cmds[i].cmd;
    if (cycle < read.t_addr && cycle < fall - alert_window) continue;
    if (cycle > read.t_done) break;
    $display("  cycle %0d (AR + %0d, S + %0d)%s: %s", cycle, cycle - read.t_addr, cycle - fall,
             (cmd.rank == where.rank && cmd.bg == where.bg && cmd.ba == where.ba &&
              is_cas(cmd.kind) && cmd.col == 8 * where.col) ? " *" : "", cmd_text(cmd));
  end
endfunction

// The load of urgent_bound with parity errors on random commands. An urgent
// read outstanding within the recovery time of an alert sample is held to
// 128 cycles from AR plus that time for each such alert, and every other
// read to 128 cycles. The model checks the full bound from entry as well.
task automatic test_alert_urgent();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] line;
  tb_axi_txn           txn;
  tb_axi_txn           urgent      [$];
  longint              refresh_at  [$];
  tb_cmd_e             kinds       [4] = '{CmdRda, CmdWra, CmdAct, CmdAny};
  bit           [31:0] count;
  int                  cycles;
  int                  next_alert;
  int                  alerts;
  int                  counted     [2];
  int                  over        [2];
  longint              worst       [2];
  longint              largest     [2];
  longint              margin      [2];
  longint              latency;
  longint              limit;
  longint              extra;
  bit                  crossed;
  tb_axi_txn           worst_read;

  max_cycles              = 600_000;
  cfg                     = ddr4_3200();
  cfg.check_refresh       = 1;
  settings                = ctrl_defaults();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 3;
  settings.page_policy0   = 1;
  alert_start(cfg, settings);
  if (!model.urgent_checked) tb_log::error("the urgent bound is not checked with these settings");
  $display("CONFIG alert recovery term of the urgent bound %0d cycles",
           model.alert_recovery_cycles());

  cycles = 6 * cfg.refi / 4;
  foreach (master[p]) master[p].set_pace(0, 100);
  next_alert = 1000;
  alerts     = 0;
  for (int cycle = 0; cycle < cycles; cycle++) begin
    for (int p = 0; p < 3; p++) begin
      if (master[p].outstanding() < 24) begin
        txn = line_txn(1'b1, random_line(), rng.bits512(), '1, 8'(p));
        txn.build_segments();
        if (!model.write_blocked(txn)) master[p].submit(txn);
      end
    end
    if (master[3].outstanding() < 4) begin
      line = random_line();
      if (!model.known(line) && !model.owners.exists(line)) place_line(line);
      txn = line_txn(1'b0, line, '0, '1, 8'(rng.below(4)));
      urgent.push_back(txn);
      master[3].submit(txn);
    end
    if (cycle == next_alert && cycle < cycles - 3000) begin
      u_phy.corrupt_parity_next(kinds[alerts%4], rng.below(4));
      alerts++;
      next_alert += rng.range(1500, 2500);
    end
    @(posedge clk);
  end
  wait_idle();
  wait_quiet(200);

  // Bound of each read outside refresh
  foreach (u_mon.log_cmds[i])
    if (u_mon.log_cmds[i].cmd.kind == CmdRef) refresh_at.push_back(u_mon.log_cmds[i].cycle);
  foreach (counted[k]) begin
    counted[k] = 0;
    over[k]    = 0;
    worst[k]   = 0;
    largest[k] = 0;
    margin[k]  = 1 << 30;
  end
  foreach (urgent[i]) begin
    if (!urgent[i].done || during_refresh(urgent[i], refresh_at)) continue;
    extra   = model.alert_term(urgent[i], 1'b0);
    crossed = (extra != 0);
    latency = urgent[i].t_done - urgent[i].t_addr;
    limit   = 128 + extra;
    counted[crossed]++;
    if (latency > worst[crossed]) begin
      worst[crossed] = latency;
      if (crossed) worst_read = urgent[i];
    end
    if (limit > largest[crossed]) largest[crossed] = limit;
    if (limit - latency < margin[crossed]) margin[crossed] = limit - latency;
    if (latency > limit) begin
      over[crossed]++;
      if (over[crossed] <= 4)
        tb_log::error($sformatf("urgent read %s a recovery took %0d cycles, bound %0d: %s",
                                crossed ? "across" : "outside", latency, limit, urgent[i].text()));
    end
  end

  if (worst_read != null) show_recovery_path(worst_read);
  reg_read(RegAlertCnt, count);
  $display("MEASURE urgent reads across a recovery, AR to last R: max %0d cycles over %0d reads, largest bound %0d, least margin %0d, %0d over their bound",
           worst[1], counted[1], largest[1], margin[1], over[1]);
  $display("MEASURE urgent reads outside recoveries, AR to last R: max %0d cycles over %0d reads, least margin %0d to 128, %0d over 128",
           worst[0], counted[0], margin[0], over[0]);
  $display("MEASURE model bound from entry, every urgent read: largest %0d, least margin %0d, %0d reads with a recovery term",
           model.max_urgent_bound, model.min_urgent_margin, model.urgent_alert_reads);
  $display("MEASURE %0d parity errors injected, %0d alerts, ALERT_CNT %0d", alerts,
           alert_falls.size(), count);
  if (counted[1] == 0) tb_log::error("no urgent read overlapped a recovery");
  check_alert_end(alert_falls.size(), alerts);
endtask

// =============================================================================
// ref_replay_sre_2x, ref_replay_sre_4x
// =============================================================================

// A parity error on a rank 1 command a few cycles after a REF to rank 0
// puts that REF in the window. The device has executed it and then gets its
// replay, so it counts one REF more than the controller. Rank 0 then enters
// self-refresh and is woken by one read, with pull-in off, so the first
// scheduled REF after SRX comes one refresh interval later. Extra REF that
// the device owes and does not get fail its check at tXS + extras x tRFC +
// one interval after SRX.
task automatic test_ref_replay_sre(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  bit           [29:0] line;
  longint              ref_seen;
  longint              ref_cycle;
  longint              sample;
  int                  doubled;
  int                  rounds;
  int                  alerts;
  int                  replayed;
  int                  waited;
  int                  interval;

  max_cycles       = 400_000;
  cfg              = maint_cfg(mode, 12480, 1'b1);
  settings         = ctrl_defaults();
  settings.pull_in = 0;
  alert_start(cfg, settings);
  interval = cfg.refi / mode / 4;
  pick_rank_pages(2, pages);
  fill_pages(pages);
  watch_begin();

  doubled = 0;
  rounds  = 0;
  alerts  = 0;
  while (doubled < 4 && rounds < 10) begin
    rounds++;

    // Reads of rank 1 until a REF to rank 0, which is idle and refreshes on
    // time, then an error on a command just after that REF
    random_pace(10, 70);
    ref_seen  = u_mon.counts[CmdRef];
    ref_cycle = -1;
    waited    = 0;
    while (waited < 2 * interval + 400) begin
      for (int p = 0; p < 3; p++) begin
        if (master[p].outstanding() < 4) begin
          line = pages[1+2*rng.below(2)] + 30'(rng.below(64));
          master[p].submit(line_txn(1'b0, line, '0, '1, 8'(p)));
        end
      end
      @(posedge clk);
      waited++;
      if (ref_cycle < 0 && u_mon.counts[CmdRef] != ref_seen) begin
        ref_seen = u_mon.counts[CmdRef];
        for (int i = u_mon.log_cmds.size() - 1; i >= 0; i--) begin
          if (u_mon.log_cmds[i].cmd.kind == CmdRef) begin
            if (u_mon.log_cmds[i].cmd.rank == 0) ref_cycle = u_mon.log_cmds[i].cycle;
            break;
          end
        end
        // Three cycles keep the REF clear of tPAR_UNKNOWN, so the device executes it
        if (ref_cycle >= 0) begin
          u_phy.corrupt_parity_from(CmdAny, 4 * (ref_cycle + 3));
          waited = 2 * interval;
        end
      end
    end
    wait_idle();
    if (ref_cycle < 0) continue;
    wait_alert(alerts + 1, 4000, sample);
    if (sample < 0) break;
    alerts++;
    wait_alert_count(alerts);
    recovery_wait_idle(20000);

    // A REF to rank 0 on the DFI within the recovery is a replay of one
    // that the device already executed
    replayed = 0;
    foreach (u_mon.log_cmds[i])
      if (u_mon.log_cmds[i].cmd.kind == CmdRef && u_mon.log_cmds[i].cmd.rank == 0 &&
          u_mon.log_cmds[i].cycle > sample && u_mon.log_cmds[i].cycle < sample + 400 &&
          sample - ref_cycle < alert_window)
        replayed++;
    $display("MEASURE round %0d: REF in cycle %0d, alert sample %0d, %0d REF replayed", rounds,
             ref_cycle, sample, replayed);
    if (replayed == 0) continue;
    doubled++;

    // Self-refresh, one read to rank 0, then awake past the extras deadline
    set_power(16'hFFFF, 100, 1'b0, 1'b1);
    wait_sleep(2'b01, 4 * interval, waited);
    if (waited < 0) tb_log::error($sformatf("round %0d: rank 0 never reported sleep", rounds));
    wait_cycles(rng.range(50, 500));
    set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
    line = pages[0] + 30'(rng.below(64));
    run_txn(3, line_txn(1'b0, line, '0, '1, 8'h3));
    wait_cycles(2 * interval + cfg.xs / 4 + mode * model.rfc_cycles + 100);
    if (u_phy.extra_refresh_owed(0) != 0)
      tb_log::error($sformatf("round %0d: %0d extra REF owed after the SRX", rounds,
                              u_phy.extra_refresh_owed(0)));
  end

  wait_quiet(40, 20000);
  check_refresh_totals();
  check_alert_end(alerts, alerts);
  $display("MEASURE refresh mode %0dx: %0d rounds, %0d recoveries with a replayed REF", mode,
           rounds, doubled);
  if (doubled == 0) tb_log::error("no recovery replayed a REF that the device had executed");
endtask

// =============================================================================
// alert_reopen_row, alert_reopen_act, alert_reopen_2banks
// =============================================================================

// Lost commands of one bank, from the DFI log of the lost cycles
typedef struct {
  bit pre;
  bit act;
  bit act_other;
  bit cas;
} reopen_lost_t;

function automatic reopen_lost_t reopen_lost(longint sample, int bg, int ba, int row);
  reopen_lost_t lost;
  tb_cmd_t      cmd;
  lost = '{default: 1'b0};
  foreach (u_mon.log_cmds[i]) begin
    if (u_mon.log_cmds[i].cycle < sample + 2 - alert_window) continue;
    if (u_mon.log_cmds[i].cycle > sample + 2) break;
    cmd = u_mon.log_cmds[i].cmd;
    if (cmd.rank != 0) continue;
    if (cmd.kind == CmdPrea) lost.pre = 1'b1;
    if (cmd.bg != bg || cmd.ba != ba) continue;
    if (cmd.kind == CmdPre) lost.pre = 1'b1;
    if (cmd.kind == CmdAct && cmd.row == row) lost.act = 1'b1;
    if (cmd.kind == CmdAct && cmd.row != row) lost.act_other = 1'b1;
    if (is_cas(cmd.kind) && lost.act) lost.cas = 1'b1;
  end
  return lost;
endfunction

// A PRE of the bank on the DFI from cycle first up to the lost cycles
function automatic bit reopen_pre_before(longint first, longint sample, int bg, int ba);
  tb_cmd_t cmd;
  foreach (u_mon.log_cmds[i]) begin
    if (u_mon.log_cmds[i].cycle < first) continue;
    if (u_mon.log_cmds[i].cycle >= sample + 2 - alert_window) break;
    cmd = u_mon.log_cmds[i].cmd;
    if (cmd.rank == 0 && cmd.bg == bg && cmd.ba == ba && cmd.kind == CmdPre) return 1'b1;
  end
  return 1'b0;
endfunction

// Each round opens row R1 in one bank (two in the 2banks variant), then
// reads three lines of row R2 of the same bank with the parity of the first
// RD corrupted. The window decides how much of PRE, ACT and CAS is lost.
// The round counts as a hit when the lost commands are those of the variant.
task automatic test_alert_reopen(string which);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] lines     [$];
  bit           [29:0] opened    [2];
  bit           [29:0] reads     [$];
  int                  banks;
  int                  bg        [2];
  int                  ba        [2];
  int                  row_old   [2];
  int                  row_new   [2];
  int                  col;
  int                  window;
  int                  alerts;
  int                  hits;
  int                  hit_pre;
  bit                  hit;
  reopen_lost_t        lost      [2];
  longint              first;
  longint              sample;

  max_cycles            = 400_000;
  cfg                   = ddr4_3200();
  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.page_policy1 = 0;
  case (which)
    "act":   window = 13;
    default: window = AlertWindowMax;
  endcase
  banks = (which == "2banks") ? 2 : 1;
  alert_start_window(cfg, settings, window);
  foreach (master[p]) master[p].set_pace(0, 100);

  // Let the idle rank finish pulling in refreshes, then take its next REF
  wait_cycles(8 * model.rfc_cycles + 1000);
  wait_next_refresh(2 * cfg.refi / 4);

  alerts = 0;
  hits   = 0;
  for (int round = 0; round < 10 && (round < 3 || hits == 0); round++) begin
    // Banks in different groups, rows R1 and R2 apart
    bg[0] = rng.below(4);
    ba[0] = rng.below(4);
    bg[1] = (bg[0] + 1 + rng.below(3)) % 4;
    ba[1] = rng.below(4);
    reads.delete();
    for (int b = 0; b < banks; b++) begin
      row_old[b] = rng.below(1 << 15);
      row_new[b] = row_old[b] + 1 + rng.below(1 << 15);
      col        = rng.below(32) * 4;
      opened[b]  = alert_line(0, bg[b], ba[b], row_old[b], col);
      lines.push_back(opened[b]);
      for (int k = 0; k < 3; k++) begin
        reads.push_back(alert_line(0, bg[b], ba[b], row_new[b], (col + 4 * k) % 128));
        lines.push_back(reads[$]);
      end
    end

    // Known data in both rows, then R1 open clear of the next refresh
    foreach (lines[i]) begin
      if (model.known(lines[i])) continue;
      while (master[i%NumPorts].outstanding() >= 8) @(posedge clk);
      master[i%NumPorts].submit(line_txn(1'b1, lines[i], rng.bits512(), '1, 8'h0));
    end
    wait_idle();
    wait_quiet(40, 20000);
    wait_clear_of_refresh(400);
    for (int b = 0; b < banks; b++) master[b].submit(line_txn(1'b0, opened[b]));
    wait_idle();

    // Row change with the first RD corrupted
    first = longint'(tb_log::cycle);
    for (int b = 0; b < banks; b++) begin
      if (!u_phy.model.chan.open[0][4*bg[b]+ba[b]] ||
          u_phy.model.chan.row[0][4*bg[b]+ba[b]] != row_old[b])
        $display("RESULT round %0d bank %0d/%0d: R1 no longer open", round, bg[b], ba[b]);
    end
    u_phy.corrupt_parity_next(CmdRd, 0);
    foreach (reads[i]) master[i%NumPorts].submit(line_txn(1'b0, reads[i], '0, '1, 8'(i / 2)));
    wait_alert(alerts + 1, 20000, sample);
    if (sample < 0) break;
    alerts++;
    wait_alert_count(alerts);
    check_alert_log(sample, 1, 2'b01);

    hit     = 1'b1;
    hit_pre = 0;
    for (int b = 0; b < banks; b++) begin
      lost[b] = reopen_lost(sample, bg[b], ba[b], row_new[b]);
      $display("RESULT round %0d bank %0d/%0d R1 0x%0h R2 0x%0h lost:%s%s%s%s", round, bg[b],
               ba[b], row_old[b], row_new[b], lost[b].pre ? " PRE" : "",
               lost[b].act ? " ACT" : "", lost[b].act_other ? " ACT(other row)" : "",
               lost[b].cas ? " CAS" : "");
      if (!lost[b].act || !lost[b].cas) hit = 1'b0;
      if (lost[b].pre) hit_pre++;
      if (which == "act" && (lost[b].pre || !reopen_pre_before(first, sample, bg[b], ba[b])))
        hit = 1'b0;
    end
    if (which != "act" && hit_pre == 0) hit = 1'b0;
    if (hit) hits++;
    wait_idle();
    wait_quiet(100);
  end

  check_lines(lines);
  check_alert_end(alerts, alerts);
  $display("RESULT %0d rounds of %0d with the lost commands of the variant", hits, alerts);
  if (hits == 0)
    tb_log::error($sformatf("no round lost the commands of the %s variant", which));
endtask
