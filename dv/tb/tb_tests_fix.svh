// =============================================================================
// tb_tests_fix.svh : replay ordering, deadlines and maintenance corners
// =============================================================================

// =============================================================================
// Common steps
// =============================================================================

task automatic reg_write_at(bit [11:0] addr, bit [31:0] data, output longint when);
  tb_apb_op op;
  op       = new();
  op.write = 1'b1;
  op.addr  = addr;
  op.wdata = data;
  reg_access(op, 1'b0);
  when = op.t_access;
endtask

// First RD or WR to the bank and column of a line, from a log index on
function automatic int cas_index(tb_daddr_t where, bit write, int from);
  tb_cmd_t cmd;
  for (int i = from; i < u_mon.log_cmds.size(); i++) begin
    cmd = u_mon.log_cmds[i].cmd;
    if (write ? !is_write(cmd.kind) : !is_read(cmd.kind)) continue;
    if (cmd.rank == where.rank && cmd.bg == where.bg && cmd.ba == where.ba &&
        cmd.col == 8 * where.col)
      return i;
  end
  return -1;
endfunction

// ALERT is locked once init starts, so it is written ahead of the image
task automatic alert_start_window(tb_dram_cfg_t cfg, tb_ctrl_t settings, int window);
  bit [31:0] value;
  alert_window = window;
  value        = {20'h0, 4'd3, 8'(window)};
  set_config(cfg, settings);
  reset_dut();
  wait_cycles(2);
  reg_write(RegAlert, value);
  program_and_init(cfg, settings);
  reg_expect(RegAlert, value, "ALERT after init");
  alert_falls.delete();
  alert_writes_open.delete();
  u_mon.log_cmds.delete();
  u_mon.log_on = 1'b1;
  $display("CONFIG tCK %0d ps, ALERT.window %0d, ranks %0d", cfg.tck_ps, window,
           1 + cfg.two_ranks);
endtask

// =============================================================================
// alert_war
// =============================================================================

// Rounds keep clear of the REF that the idle rank takes once per tREFI, so
// that a refresh does not close the row between R and W. The meeting of a
// recovery and a refresh is the subject of alert_ref_1x and alert_ref_2x.
task automatic wait_next_refresh(int limit);
  longint refs;
  int     waited;
  refs   = u_mon.counts[CmdRef];
  waited = 0;
  while (u_mon.counts[CmdRef] == refs && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(model.rfc_cycles + 60);
endtask

task automatic wait_clear_of_refresh(int margin);
  longint last;
  int     refi_cycles;
  refi_cycles = dram_cfg.refi / 4;
  last        = -1;
  for (int i = u_mon.log_cmds.size() - 1; i >= 0 && last < 0; i--)
    if (u_mon.log_cmds[i].cmd.kind == CmdRef) last = u_mon.log_cmds[i].cycle;
  if (last < 0 || longint'(tb_log::cycle) - last + margin < refi_cycles) return;
  wait_next_refresh(int'(last + refi_cycles + margin - longint'(tb_log::cycle)));
endtask

// Every WR of the line at least ALERT.window + 1 cycles after the RD before it
function automatic int war_distance_errors(tb_daddr_t where, int from);
  int      errors;
  int      read_index;
  tb_cmd_t cmd;
  errors     = 0;
  read_index = -1;
  for (int i = from; i < u_mon.log_cmds.size(); i++) begin
    cmd = u_mon.log_cmds[i].cmd;
    if (!is_cas(cmd.kind) || cmd.rank != where.rank || cmd.bg != where.bg || cmd.ba != where.ba ||
        cmd.col != 8 * where.col)
      continue;
    if (is_read(cmd.kind)) begin
      read_index = i;
    end else if (read_index >= 0 &&
                 u_mon.log_cmds[i].cycle - u_mon.log_cmds[read_index].cycle < alert_window + 1) begin
      errors++;
      tb_log::error($sformatf(
                    "%s in DFI cycle %0d, %0d cycles after the RD of an older read, %0d required",
                    cmd_text(cmd),
                    u_mon.log_cmds[i].cycle,
                    u_mon.log_cmds[i].cycle - u_mon.log_cmds[read_index].cycle,
                    alert_window + 1
                    ));
    end
  end
  return errors;
endfunction

// Read R of a line issues its RD, then write W of the line issues its WR. A
// parity error on R, on a command between R and W, or on a command after W
// makes the controller replay R. R entered its queue before W, because it
// read the DRAM while W was queued, so it must return the line from before W.
task automatic test_alert_war();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages        [$];
  bit           [29:0] lines        [$];
  bit           [29:0] line;
  bit           [29:0] trailing;
  bit           [29:0] others       [2];
  bit           [511:0] old_data;
  bit           [511:0] new_data;
  bit           [511:0] seen;
  tb_daddr_t           where;
  tb_axi_txn           read;
  tb_axi_txn           write;
  string               variants     [3] = '{"on R", "between R and W", "after W"};
  int                  windows      [3] = '{16, 8, 18};
  int                  variant;
  int                  rounds;
  int                  alerts;
  int                  start_index;
  int                  rd_index;
  int                  wr_index;
  int                  waited;
  int                  gap;
  int                  decided      [3];
  int                  lost         [3];
  int                  wrong        [3];
  int                  close        [3];
  bit                  armed;
  longint              t_read;
  longint              t_write;
  longint              sample;

  max_cycles            = 600_000;
  cfg                   = ddr4_3200();
  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.page_policy1 = 0;
  settings.wr_hi_wm     = 2;
  settings.wr_lo_wm     = 0;
  settings.drain_min    = 4;
  alert_start_window(cfg, settings, windows[(seed-1)%3]);
  pick_pages(4, pages);
  page_lines(pages, lines);
  fill_pages(pages);
  foreach (master[p]) master[p].set_pace(0, 100);

  // Let the idle rank finish pulling in refreshes, then take its next REF
  wait_cycles(8 * model.rfc_cycles + 1000);
  wait_next_refresh(2 * cfg.refi / 4);
  foreach (decided[v]) begin
    decided[v] = 0;
    lost[v]    = 0;
    wrong[v]   = 0;
    close[v]   = 0;
  end

  rounds = 24;
  alerts = 0;
  for (int round = 0; round < rounds; round++) begin
    wait_quiet(40, 20000);
    wait_clear_of_refresh(400);
    variant   = round % 3;
    line      = pages[rng.below(pages.size())] + 30'(4 * rng.below(16) + rng.below(4));
    where     = map.decode(line);
    others[0] = (line & ~30'h3) | 30'((where.bg + 1) % 4);
    others[1] = (line & ~30'h3) | 30'((where.bg + 2) % 4);
    trailing  = ((line & ~30'h3F) | 30'(4 * rng.below(16))) | 30'((where.bg + 3) % 4);
    old_data  = model.newest(line).data;
    new_data  = rng.bits512();

    // R, then W and two writes of other bank groups a few cycles later
    start_index = u_mon.log_cmds.size();
    if (variant == 0) u_phy.corrupt_parity_next(CmdRd, 0);
    armed = (variant == 0);
    read  = line_txn(1'b0, line, '0, '1, 8'h1);
    write = line_txn(1'b1, line, new_data);
    master[0].submit(read);
    wait_cycles(rng.range(1, 4));
    master[1].submit(write);
    master[2].submit(line_txn(1'b1, others[0], rng.bits512()));
    master[3].submit(line_txn(1'b1, others[1], rng.bits512()));

    // Arm the corruption once the RD or the WR is on the DFI
    rd_index = -1;
    wr_index = -1;
    t_read   = -1;
    t_write  = -1;
    waited   = 0;
    while (alert_falls.size() == alerts && waited < 4000) begin
      @(negedge clk);
      #1;
      waited++;
      if (rd_index < 0) rd_index = cas_index(where, 1'b0, start_index);
      if (wr_index < 0) wr_index = cas_index(where, 1'b1, start_index);
      if (rd_index >= 0) t_read = u_mon.log_cmds[rd_index].cmd.t;
      if (wr_index >= 0) t_write = u_mon.log_cmds[wr_index].cmd.t;
      if (!armed && variant == 1 && rd_index >= 0) begin
        u_phy.corrupt_parity_from(CmdAny, t_read + 1);
        armed = 1'b1;
      end
      if (!armed && variant == 2 && wr_index >= 0) begin
        gap = rng.range(1, 10);
        u_phy.corrupt_parity_from(CmdAny, t_write + gap);
        master[0].submit(line_txn(1'b0, trailing, '0, '1, 8'h2));
        armed = 1'b1;
      end

      // A forwarded read leaves nothing to aim at, so any later command fails
      if (!armed && read.done && write.done) begin
        u_phy.corrupt_parity_from(CmdAny, 4 * longint'(tb_log::cycle));
        armed = 1'b1;
      end
      if (waited % 200 == 0) master[0].submit(line_txn(1'b0, trailing, '0, '1, 8'h2));
    end
    wait_alert(alerts + 1, 100, sample);
    if (sample < 0) break;
    alerts++;
    wait_alert_count(alerts);
    wait_idle();

    // Only a RD ahead of the WR decides the order
    if (rd_index < 0 || (wr_index >= 0 && wr_index < rd_index)) continue;
    decided[variant]++;
    if (u_mon.log_cmds[rd_index].cycle >= sample + 2 - alert_window) lost[variant]++;
    close[variant] += war_distance_errors(where, start_index);
    seen = read_value(read);
    $display("RESULT round %0d, parity %s: RD nCK %0d, WR nCK %0d, corrupted nCK %0d, alert %0d",
             round, variants[variant], t_read, t_write, u_phy.model.corrupted_t[alerts-1],
             sample);
    if (seen != old_data) begin
      wrong[variant]++;
      tb_log::error($sformatf(
                    "read of %s, RD at nCK %0d ahead of the WR at nCK %0d, returned %s after the parity error %s",
                    map.text(line),
                    t_read,
                    t_write,
                    (seen == new_data) ? "the write's data" : "a line that is no version",
                    variants[variant]
                    ));
    end
  end

  wait_quiet(200);
  check_lines(lines);
  check_alert_end(alerts, alerts);
  foreach (decided[v])
    $display(
        "MEASURE parity %s: %0d rounds with RD before WR, R lost %0d, wrong data %0d, WR closer than ALERT.window + 1 %0d",
        variants[v], decided[v], lost[v], wrong[v], close[v]);
  foreach (decided[v])
    if (decided[v] < 3)
      tb_log::error($sformatf("only %0d rounds with parity %s had the RD before the WR",
                              decided[v], variants[v]));
endtask

// =============================================================================
// alert_sre
// =============================================================================

// The SRE of an idle rank fails parity while writes for the rank arrive. The
// device stays in power-down, so the rank must be refreshed as before.
task automatic test_alert_sre();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  bit           [29:0] pages       [$];
  bit           [29:0] line;
  bit           [29:0] lines       [$];
  tb_axi_txn           txn;
  longint              sre_seen;
  longint              sample;
  int                  rounds;
  int                  waited;
  int                  refi_cycles;

  max_cycles = 400_000;
  cfg        = maint_cfg(1, 1560, 1'b0);
  start(cfg, ctrl_defaults());
  refi_cycles = cfg.refi / 4;
  pick_pages(2, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  traffic.write_pct = 50;
  alert_falls.delete();
  watch_begin();

  rounds = 4;
  for (int round = 0; round < rounds; round++) begin
    wait_quiet(40, 20000);
    foreach (master[p]) master[p].set_pace(0, 100);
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
      tb_log::error($sformatf("round %0d: no SRE within %0d cycles", round, waited));
      break;
    end

    // Writes reach the queues while the SRE is in the replay window
    wait_cycles(rng.range(0, 6));
    lines.delete();
    for (int k = 0; k < 6; k++) begin
      line = pages[k%2] + 30'(rng.below(64));
      txn  = (k % 3 == 2) ? line_txn(1'b1, line, rng.bits512(), partial_strobes(), 8'(k % 3)) :
          line_txn(1'b1, line, rng.bits512(), '1, 8'(k % 3));
      txn.build_segments();
      if (model.write_blocked(txn)) continue;
      master[k%3].submit(txn);
      lines.push_back(line);
    end
    wait_alert(round + 1, 4000, sample);
    if (sample < 0) break;
    wait_alert_count(round + 1);
    wait_idle();

    // Every write lands and reads back
    foreach (lines[k]) wait_in_dram(lines[k]);
    foreach (lines[k]) master[3].submit(line_txn(1'b0, lines[k], '0, '1, 8'h3));
    wait_idle();

    // The rank stays awake for twelve refresh intervals
    set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
    random_pace(10, 70);
    run_random_for(4'b1111, 12 * refi_cycles, 6);
    wait_cycles(2 * refi_cycles);
  end

  check_refresh_totals();
  check_alert_end(rounds, rounds);
  $display("MEASURE %0d corrupted SRE, %0d SRE and %0d SRX executed, %0d REF", rounds,
           u_phy.cmd_count(0, CmdSre), u_phy.cmd_count(0, CmdSrx), u_phy.cmd_count(0, CmdRef));
endtask

// =============================================================================
// urgent_stream
// =============================================================================

bit     upd_watch_on;
bit     upd_watch_last;
longint upd_rises      [$];

always @(negedge clk) begin
  if (upd_watch_on && dfi_ctrlupd_req && !upd_watch_last)
    upd_rises.push_back(longint'(tb_log::cycle));
  upd_watch_last = dfi_ctrlupd_req;
end

// RD commands to one row, located by the ACT that opened their bank
function automatic void row_reads(int rank, int bg, int ba, int row, longint first_cycle,
                                  longint last_cycle, ref longint cycles[$]);
  int      open_row[2][16];
  tb_cmd_t cmd;
  foreach (open_row[r, k]) open_row[r][k] = -1;
  foreach (u_mon.log_cmds[i]) begin
    cmd = u_mon.log_cmds[i].cmd;
    if (cmd.kind == CmdAct) open_row[cmd.rank][4*cmd.bg+cmd.ba] = cmd.row;
    if (!is_read(cmd.kind)) continue;
    if (u_mon.log_cmds[i].cycle < first_cycle || u_mon.log_cmds[i].cycle > last_cycle) continue;
    if (cmd.rank == rank && cmd.bg == bg && cmd.ba == ba && open_row[rank][4*bg+ba] == row)
      cycles.push_back(u_mon.log_cmds[i].cycle);
  end
endfunction

task automatic test_urgent_stream();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages         [$];
  bit           [29:0] scrub_page;
  bit           [29:0] line;
  tb_daddr_t           scrub_where;
  tb_axi_txn           txn;
  int                  last_row      [16];
  int                  bank;
  int                  row;
  int                  duration;
  int                  zq_interval;
  int                  upd_interval;
  int                  scrub_interval;
  int                  zq_limit;
  int                  scrub_gap_limit;
  int                  expected;
  int                  phase;
  int                  upd_late;
  int                  upd_bad;
  int                  upd_limit;
  int                  owed;
  int                  count;
  int                  limit;
  longint              multiple;
  longint              zq_gap;
  longint              zq_max;
  longint              scrub_max;
  longint              upd_start;
  longint              stream_start;
  longint              stream_end;
  longint              scrub_reads   [$];
  longint              previous;
  int unsigned         reads_seen;
  longint              read_progress;
  bit                  stall_reported;

  max_cycles              = 400_000;
  cfg                     = maint_cfg(1, 12480, 1'b0);
  settings                = ctrl_defaults();
  settings.urgent_port    = 0;
  settings.urgent_port_en = 1;
  settings.age_scrub      = 64;
  start(cfg, settings);

  // Write pools of ports 1 to 3, and a scrub page that no port touches
  pick_pages(7, pages);
  scrub_page = pages.pop_back();
  fill_pages(pages);
  for (int k = 0; k < 64; k++) preset_line(scrub_page + 30'(k));
  scrub_where = map.decode(scrub_page);
  wait_quiet(100, 20000);

  zq_interval     = 2000;
  upd_interval    = 2000;
  scrub_interval  = 1200;
  zq_limit        = zq_interval + model.rfc_cycles + 64;
  scrub_gap_limit = scrub_interval + settings.age_scrub + 1026;
  reg_write(RegZq, {!$test$plusargs("NO_ZQ"), 7'h0, 24'(zq_interval)});
  set_scrub(scrub_page, scrub_page + 30'd63, scrub_interval, !$test$plusargs("NO_SCRUB"));
  upd_rises.delete();
  upd_watch_on = 1'b1;
  reg_write_at(RegCtrlupd, {!$test$plusargs("NO_CTRLUPD"), 7'h0, 24'(upd_interval)}, upd_start);
  watch_begin();
  u_mon.log_cmds.delete();
  u_mon.log_on = 1'b1;
  foreach (master[p]) master[p].set_pace(0, 100);
  foreach (last_row[b]) last_row[b] = -1;

  // Urgent reads every 8 cycles, each to a new row of the next bank
  duration       = 20_000;
  stream_start   = longint'(tb_log::cycle);
  reads_seen     = model.reads_checked;
  read_progress  = stream_start;
  stall_reported = 1'b0;
  for (int cycle = 0; cycle < duration; cycle++) begin
    if (model.reads_checked != reads_seen) begin
      reads_seen    = model.reads_checked;
      read_progress = longint'(tb_log::cycle);
    end else if (!stall_reported && longint'(tb_log::cycle) - read_progress > 1000) begin
      stall_reported = 1'b1;
      tb_log::info($sformatf(
                   "no read completed since cycle %0d: %0d ZQCS, %0d REF, %0d update requests so far, dfi_ctrlupd_req %0d",
                   read_progress, watch_times[0][CmdZqcs].size(), watch_times[0][CmdRef].size(),
                   upd_rises.size(), dfi_ctrlupd_req));
    end
    if (cycle % 8 == 0) begin
      bank = (cycle / 8) % 16;
      do row = rng.below(1 << cfg.row_bits);
      while (row == last_row[bank] || (bank / 4 == scrub_where.ba && row == scrub_where.row));
      last_row[bank] = row;
      line = line_at(0, bank % 4, bank / 4, row, rng.below(128));
      preset_line(line);
      master[0].submit(line_txn(1'b0, line, '0, '1, 8'(rng.below(4))));
    end
    for (int p = 1; p < NumPorts; p++) begin
      if (master[p].outstanding() >= 8) continue;
      line = pages[2*(p-1)+rng.below(2)] + 30'(rng.below(64));
      txn  = line_txn(1'b1, line, rng.bits512(), '1, 8'(p));
      txn.build_segments();
      if (!model.write_blocked(txn)) master[p].submit(txn);
    end
    @(posedge clk);
  end
  stream_end = longint'(tb_log::cycle);
  wait_idle();
  upd_watch_on = 1'b0;
  set_scrub(scrub_page, scrub_page + 30'd63, scrub_interval, 1'b0);

  // ZQCS at most ZQ.interval + tRFC + 64 apart
  zq_max   = 0;
  previous = stream_start;
  foreach (watch_times[0][CmdZqcs][i]) begin
    if (watch_times[0][CmdZqcs][i] > stream_end) break;
    zq_gap = watch_times[0][CmdZqcs][i] - previous;
    if (zq_gap > zq_max) zq_max = zq_gap;
    previous = watch_times[0][CmdZqcs][i];
  end
  if (stream_end - previous > zq_max) zq_max = stream_end - previous;
  $display("MEASURE ZQCS: %0d in %0d cycles, longest gap %0d cycles (limit %0d)",
           watch_times[0][CmdZqcs].size(), duration, zq_max, zq_limit);
  if (zq_max > zq_limit)
    tb_log::error($sformatf("ZQCS %0d cycles apart under the urgent stream, limit %0d", zq_max,
                            zq_limit));

  // dfi_ctrlupd_req within ALERT.window + 32 cycles of every multiple of the
  // interval, plus tRP and a tRFC for each REF owed then. The owed count is
  // taken as the REF of the busiest rank between the multiple and the rise,
  // which the update issues first. The enable takes effect in or right after
  // the APB access cycle.
  upd_late  = 0;
  upd_bad   = 0;
  upd_limit = 0;
  foreach (upd_rises[i]) begin
    phase    = int'((upd_rises[i] - upd_start) % upd_interval);
    multiple = upd_rises[i] - phase;
    if (phase >= upd_interval - 1) continue;
    owed = 0;
    for (int r = 0; r < rank_count(); r++) begin
      count = 0;
      for (int k = 0; k < watch_times[r][CmdRef].size(); k++)
        if (watch_times[r][CmdRef][k] >= multiple && watch_times[r][CmdRef][k] <= upd_rises[i])
          count++;
      if (count > owed) owed = count;
    end
    limit = model.alert_window + 32 + model.rp_cycles + owed * model.rfc_cycles;
    if (phase > upd_late && phase < upd_interval / 2) begin
      upd_late  = phase;
      upd_limit = limit;
    end
    if (phase > limit + 1) upd_bad++;
  end
  expected = int'((stream_end - upd_start - 34) / upd_interval);
  $display("MEASURE dfi_ctrlupd_req: %0d rises, %0d expected, latest %0d cycles after its multiple (limit %0d there)",
           upd_rises.size(), expected, upd_late, upd_limit);
  if (upd_rises.size() < expected || upd_bad != 0)
    tb_log::error($sformatf(
                  "dfi_ctrlupd_req rose %0d times for %0d intervals, %0d later than their limit",
                  upd_rises.size(),
                  expected,
                  upd_bad
                  ));

  // One scrub read every SCRUB.interval. Consecutive lines of the scrub page
  // lie in the four bank groups, so its row is watched in all four banks.
  for (int group = 0; group < 4; group++)
    row_reads(scrub_where.rank, group, scrub_where.ba, scrub_where.row, stream_start, stream_end,
              scrub_reads);
  scrub_reads.sort();
  scrub_max = 0;
  previous  = stream_start;
  foreach (scrub_reads[i]) begin
    if (scrub_reads[i] - previous > scrub_max) scrub_max = scrub_reads[i] - previous;
    previous = scrub_reads[i];
  end
  if (stream_end - previous > scrub_max) scrub_max = stream_end - previous;
  expected = duration / scrub_interval - 1;
  $display("MEASURE scrub reads: %0d in %0d cycles, %0d expected, longest gap %0d (limit %0d)",
           scrub_reads.size(), duration, expected, scrub_max, scrub_gap_limit);
  if (scrub_reads.size() < expected || scrub_max > scrub_gap_limit)
    tb_log::error($sformatf(
                  "scrubber read %0d lines with gaps up to %0d cycles, %0d expected at most %0d apart",
                  scrub_reads.size(),
                  scrub_max,
                  expected,
                  scrub_gap_limit
                  ));
  $display("MEASURE max write latency %0d, max urgent read latency %0d over %0d reads",
           model.max_write_latency, model.max_urgent_latency, model.urgent_reads);
endtask

// =============================================================================
// ref_off_init
// =============================================================================

task automatic test_ref_off_init();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];

  cfg                 = ddr4_3200();
  settings            = ctrl_defaults();
  settings.refresh_en = 0;
  start(cfg, settings);
  pick_pages(2, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  random_pace(10, 70);
  run_random_for(4'b1111, 4000, 6);

  // Idle for three refresh intervals
  wait_cycles(3 * cfg.refi / 4);
  $display("MEASURE %0d REF on the DFI with REF.enable clear", u_mon.counts[CmdRef]);
  if (u_mon.counts[CmdRef] != 0)
    tb_log::error($sformatf("%0d REF issued while REF.enable was clear", u_mon.counts[CmdRef]));
endtask

// =============================================================================
// scrub_ce_count
// =============================================================================

task automatic test_scrub_ce_count();
  /*verilator no_inline_task*/
  bit           [29:0] pages      [$];
  bit           [29:0] first;
  bit           [29:0] line;
  bit           [31:0] ce_before;
  bit           [31:0] ce_after;
  bit           [31:0] info;
  int                  interval;
  int                  word;
  int                  bit_index;

  start(ddr4_3200(), ctrl_defaults());
  pick_pages(1, pages);
  fill_pages(pages);
  wait_quiet(100, 20000);
  first    = pages[0] + 30'd16;
  interval = 64;

  for (int iter = 0; iter < 6; iter++) begin
    line      = first + 30'(rng.below(16));
    word      = rng.below(8);
    bit_index = rng.below(72);
    wait_in_dram(line);
    backdoor_flip(line, word, bit_index);
    reg_write(RegEccLogInfo, 32'h8000_0000);
    reg_read(RegEccCeCnt, ce_before);

    // Three passes over the 16 lines, the first one corrects the line
    set_scrub(first, first + 30'd15, interval, 1'b1);
    wait_in_dram(line, 16 * interval + 2000);
    wait_cycles(2 * 16 * interval);
    set_scrub(first, first + 30'd15, interval, 1'b0);
    wait_quiet(50, 20000);

    reg_read(RegEccCeCnt, ce_after);
    reg_read(RegEccLogInfo, info);
    $display("MEASURE word %0d bit %0d: ECC_CE_CNT +%0d, ECC_LOG_INFO %h", word, bit_index,
             ce_after - ce_before, info);
    if (ce_after - ce_before != 1)
      tb_log::error($sformatf(
                    "ECC_CE_CNT moved by %0d for one corrected scrub error", ce_after - ce_before));
    if (!info[31] || !info[9])
      tb_log::error($sformatf("ECC_LOG_INFO %h, expected valid and scrub", info));
  end
endtask

// =============================================================================
// sr_exit_2x and sr_exit_4x
// =============================================================================

// Idle gaps of random length leave the REF count odd, or not a multiple of
// four, when the traffic stops. Every SRE must still come at a whole count,
// so no exit owes extra refreshes.
task automatic test_sr_exit(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  bit           [29:0] pages     [$];
  int                  waited;
  int                  round;
  int                  uneven;
  int                  interval;

  max_cycles = 600_000;
  cfg        = maint_cfg(mode, 3120, 1'b0);
  start(cfg, ctrl_defaults());
  interval = cfg.refi / mode / 4;
  pick_pages(2, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  traffic.write_pct = 50;
  set_power(16'hFFFF, 100, 1'b0, 1'b1);
  watch_begin();

  // Enter and leave until three entries started from an uneven count
  round  = 0;
  uneven = 0;
  while (round < 24 && (uneven < 3 || round < 6)) begin
    random_pace(10, 80);
    run_random_for(4'b1111, rng.range(100, 4 * interval), 6);
    if (u_phy.rank[0].fgr_refs % mode != 0) uneven++;
    wait_sleep(2'b01, (2 * refresh_limit() + 2) * model.rfc_cycles + 4 * interval + 500, waited);
    if (waited < 0) tb_log::error($sformatf("round %0d: the rank never reported sleep", round));
    wait_cycles(rng.range(50, 3 * interval));
    round++;
  end

  // Awake for two refresh intervals, so the last extras fall due
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  run_random_for(4'b1111, 300, 6);
  wait_cycles(2 * interval);

  $display("MEASURE %0dx mode: %0d SRE, %0d idle from an uneven count, %0d after a count that owes extras, %0d REF owed at the end",
           mode, u_phy.cmd_count(0, CmdSre), uneven, u_phy.owing_entries(0),
           u_phy.extra_refresh_owed(0));
  if (uneven == 0)
    tb_log::error($sformatf("no idle gap began at a REF count that is not a multiple of %0d", mode));
  if (u_phy.owing_entries(0) != 0)
    tb_log::error($sformatf("%0d SRE after a REF count that is not a multiple of %0d",
                            u_phy.owing_entries(0), mode));
  if (u_phy.extra_refresh_owed(0) != 0)
    tb_log::error($sformatf("%0d extra REF still owed after the last SRX",
                            u_phy.extra_refresh_owed(0)));
  check_refresh_totals();
endtask

// =============================================================================
// mrs_channel
// =============================================================================

localparam bit [11:0] RegChanFeat = 12'h0C4;
localparam bit [11:0] RegChanPhy = 12'h0C8;

// Latencies and phases for new DBI and parity settings, with the PHY delays
// of the base configuration
function automatic tb_dram_cfg_t channel_cfg(tb_dram_cfg_t base, bit wr_dbi, bit rd_dbi, int pl);
  tb_dram_cfg_t cfg;
  cfg            = base;
  cfg.wr_dbi     = wr_dbi;
  cfg.rd_dbi     = rd_dbi;
  cfg.rd_dbi_add = rd_dbi ? ((cfg.tck_ps >= 937) ? 2 : 3) : 0;
  cfg.pl         = pl;
  cfg.phy_wrlat  = write_latency(cfg) - (write_latency(base) - base.phy_wrlat);
  cfg.rddata_en  = read_latency(cfg) - (read_latency(base) - base.rddata_en);
  set_cas_phases(cfg);
  free_phases(cfg);
  return cfg;
endfunction

task automatic channel_mrs(tb_dram_cfg_t cfg, output int cycles);
  tb_mr_set_t mrs;
  bit [17:0] mr5;
  bit [31:0] status;
  bit [31:0] feat;
  bit [31:0] phy;

  mrs  = mr_values(cfg);
  mr5  = mrs[5];
  feat = {4'(cfg.rd_dbi_add), 4'(cfg.pl), 21'h0, 1'(cfg.parity), 1'(cfg.rd_dbi), 1'(cfg.wr_dbi)};
  phy  = {8'h0, 2'(cfg.pre_phase), 2'(cfg.act_phase), 2'(cfg.wr_phase), 2'(cfg.rd_phase), 2'h0,
          6'(cfg.rddata_en), 2'h0, 6'(cfg.phy_wrlat)};
  reg_write(RegChanFeat, feat);
  reg_write(RegChanPhy, phy);
  reg_write(RegIntStatus, 32'h20);
  reg_write(RegMrsCmd, {1'b1, 2'b0, 1'b1, 2'b0, 2'b11, 1'b0, 3'd5, 2'b0, mr5});

  cycles = 0;
  status = 32'h10;
  while (status[4] && cycles < 20000) begin
    wait_cycles(8);
    cycles += 10;
    reg_read(RegStatus, status);
  end
  if (status[4]) tb_log::error("STATUS.mrs_busy still set 20000 cycles after a channel-wide MRS");
  reg_read(RegIntStatus, status);
  if (!status[5]) tb_log::error("INT_STATUS.mrs_done not set after a channel-wide MRS");

  // Controller copies and the devices' own MR5
  reg_expect(RegFeat, {29'h0, 1'(cfg.parity), 1'(cfg.rd_dbi), 1'(cfg.wr_dbi)}, "FEAT");
  reg_expect(RegLat, {4'(cfg.rd_dbi_add), 4'(cfg.pl), 2'h0, 6'(cfg.al), 2'h0, 6'(cfg.cwl), 2'h0,
                      6'(cfg.cl)}, "LAT");
  reg_expect(RegPhy, {12'h0, 4'(cfg.phy_rdlat), 2'h0, 6'(cfg.rddata_en), 2'h0,
                      6'(cfg.phy_wrlat)}, "PHY");
  reg_expect(RegPhase, {24'h0, 2'(cfg.pre_phase), 2'(cfg.act_phase), 2'(cfg.wr_phase),
                        2'(cfg.rd_phase)}, "PHASE");
  reg_expect(12'(RegMr0 + 4 * 5), {14'h0, mr5}, "MR5");
  for (int r = 0; r < 2; r++) begin
    if (u_phy.rank[r].mr[5] != mr5)
      tb_log::error($sformatf("rank %0d holds MR5 %05h, expected %05h", r, u_phy.rank[r].mr[5],
                              mr5));
  end
endtask

task automatic test_mrs_channel();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        base;
  tb_dram_cfg_t        cfg;
  tb_mr_set_t          mrs;
  bit           [29:0] pages     [$];
  bit           [29:0] lines     [$];
  bit           [17:0] mr5;
  bit                  wr_dbi    [4] = '{1, 1, 0, 0};
  bit                  rd_dbi    [4] = '{1, 1, 0, 1};
  int                  pl        [4] = '{6, 8, 8, 6};
  int                  cycles;
  int unsigned         reads_before;

  max_cycles     = 400_000;
  base           = ddr4_3200();
  base.two_ranks = 1;
  cfg            = with_rd_dbi(base);
  base.rtw       = cfg.rtw;
  start(base, ctrl_defaults());
  pick_rank_pages(3, pages);
  fill_pages(pages);
  page_lines(pages, lines);
  foreach (pages[i]) traffic.add_page(pages[i]);

  // A per-rank MRS may not change a mirrored field of MR5
  mrs     = mr_values(base);
  mr5     = mrs[5];
  mr5[11] = 1'b1;
  reg_write(RegMrsCmd, {1'b1, 2'b0, 1'b0, 2'b0, 2'b11, 1'b0, 3'd5, 2'b0, mr5}, 1'b1);
  wait_cycles(200);
  for (int r = 0; r < 2; r++) begin
    if (u_phy.rank[r].mr[5] != mrs[5])
      tb_log::error($sformatf("a refused per-rank MRS reached rank %0d", r));
  end

  random_pace(20, 60);
  alert_traffic_on = 1'b1;
  fork
    alert_random_traffic(4'b1111, 8);
  join_none

  foreach (pl[step]) begin
    wait_cycles(rng.range(600, 1500));
    cfg = channel_cfg(base, wr_dbi[step], rd_dbi[step], pl[step]);
    if (cfg_problem(cfg) != "") tb_log::error($sformatf("step %0d: %s", step, cfg_problem(cfg)));
    reads_before = model.reads_checked;
    channel_mrs(cfg, cycles);
    $display("MEASURE step %0d: write DBI %0d, read DBI %0d, PL %0d, busy about %0d cycles, %0d reads checked before",
             step, cfg.wr_dbi, cfg.rd_dbi, cfg.pl, cycles, reads_before);
  end
  wait_cycles(1500);

  alert_stop_traffic();
  check_lines(lines);
  $display("MEASURE %0d reads and %0d writes checked across %0d channel-wide MRS",
           model.reads_checked, model.writes_checked, 4);
endtask

// =============================================================================
// mrs_mr3_refresh_2x, mrs_mr3_refresh_4x
// =============================================================================

// Per-rank MRS to MR3 of rank 0, or channel-wide to both ranks
task automatic mr3_write(bit [17:0] value, bit channel);
  bit [31:0] status;
  bit        cleared;
  int        busy;
  tb_mrs_t   mrs;

  if (!channel) begin
    mrs = '{3, value, 2'b01};
    busy = 0;
    run_mrs(mrs, 1'b0, busy);
    return;
  end
  reg_write(RegIntStatus, 32'h20);
  reg_write(RegMrsCmd, {1'b1, 2'b0, 1'b1, 2'b0, 2'b11, 1'b0, 3'd3, 2'b0, value});
  wait_status_clear(32'h10, 20000, cleared);
  if (!cleared) tb_log::error("STATUS.mrs_busy still set 20000 cycles after a channel-wide MRS");
  reg_read(RegIntStatus, status);
  if (!status[5]) tb_log::error("INT_STATUS.mrs_done not set after a channel-wide MRS");
endtask

// Rank 0 takes a run-time MRS to MR3 that rewrites the value it holds, at a
// REF count that is not a multiple of the mode. The device restarts its
// count there, and the rank then enters and leaves self-refresh. Under
// +CHANNEL the MRS is channel-wide and reaches both ranks. The device model
// fails an SRE with extras owed and extras still owed one interval after
// SRX, and the test checks the second itself as well.
task automatic test_mrs_mr3_refresh(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  tb_mr_set_t          initial_mr;
  bit           [29:0] pages   [$];
  bit           [29:0] lines   [$];
  bit           [ 1:0] ranks;
  bit                  channel;
  bit                  owes    [2];
  int                  at_sre  [2];
  int                  interval;
  int                  rounds;
  int                  aimed;
  int                  refs;
  int                  count;
  int                  at_mrs;
  int                  waited;

  channel    = $test$plusargs("CHANNEL");
  max_cycles = 2_000_000;
  cfg        = maint_cfg(mode, 12480, channel);
  settings   = ctrl_defaults();

  // Pull-in stays off, because the device takes the first REF after SRX as
  // its extras, and a pull-in there would pay the ones the rank never sent
  settings.pull_in = 0;
  start(cfg, settings);
  interval = cfg.refi / mode / 4;
  ranks    = channel ? 2'b11 : 2'b01;
  pick_rank_pages(3, pages);
  page_lines(pages, lines);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  traffic.write_pct = 50;
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  u_mon.log_on = 1'b1;
  watch_begin();

  aimed  = 0;
  rounds = 0;
  while ((aimed < 2 || rounds < 3) && rounds < 8) begin
    rounds++;
    random_pace(10, 70);
    run_random_for(4'b1111, rng.range(100, 2 * interval), 6);
    wait_ref_settled(0, model.rfc_cycles + 32, 4 * interval);

    // Idle rank 0 until its count owes extras
    for (int step = 0; step < 2 * mode && u_phy.rank[0].fgr_refs % mode == 0; step++) begin
      refs   = u_phy.cmd_count(0, CmdRef);
      waited = 0;
      while (u_phy.cmd_count(0, CmdRef) == refs && waited < 2 * interval) begin
        @(posedge clk);
        waited++;
      end
      wait_ref_settled(0, model.rfc_cycles + 32, 4 * interval);
    end

    // The device count just before the MRS, from the REF that followed it
    refs  = u_phy.cmd_count(0, CmdRef);
    count = u_phy.rank[0].fgr_refs;
    mr3_write(u_phy.rank[0].mr[3], channel);
    at_mrs = count + (u_phy.cmd_count(0, CmdRef) - refs) - u_phy.rank[0].fgr_refs;
    if (at_mrs % mode != 0) aimed++;

    set_power(16'hFFFF, 32, 1'b0, 1'b1);
    wait_sleep(ranks, 8 * interval, waited);
    if (waited < 0) tb_log::error($sformatf("round %0d: ranks %b never reported sleep", rounds, ranks));
    for (int r = 0; r < 2; r++) begin
      owes[r]   = u_phy.rank[r].sre_owes;
      at_sre[r] = u_phy.rank[r].fgr_refs;
    end
    $display("RESULT round %0d: MRS to MR3 at REF count %0d, SRE at device count %0d (rank 1 %0d), device owes extras %0d (rank 1 %0d)",
             rounds, at_mrs, at_sre[0], at_sre[1], owes[0], owes[1]);

    // Wake, and the extras are due within one interval of the SRX
    sleep_and_wake_of(ranks, mode, interval);
  end

  pool_all(pages);
  run_random_for(4'b1111, 2 * interval, 6);
  wait_cycles(2 * interval);
  check_lines(lines);
  check_refresh_totals();
  initial_mr = mr_values(cfg);
  for (int r = 0; r < 2; r++)
    if (ranks[r] && u_phy.rank[r].mr[3] != initial_mr[3])
      tb_log::error($sformatf("rank %0d holds MR3 %05h, expected %05h", r, u_phy.rank[r].mr[3],
                              initial_mr[3]));
  $display("MEASURE %0dx mode, %s MRS: %0d rounds, %0d MRS to MR3 at a count that owes extras",
           mode, channel ? "channel-wide" : "per-rank", rounds, aimed);
  if (aimed == 0) tb_log::error("no MRS to MR3 came at a REF count that owes extras");
endtask
