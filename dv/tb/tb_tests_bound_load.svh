// =============================================================================
// tb_tests_bound_load.svh : class bounds and scrub rate under urgent load
// =============================================================================

// =============================================================================
// Common steps
// =============================================================================

int load_bursts;
int load_long_bursts;
int load_qos_urgent;

// Urgent port 2 and an AxQOS threshold from 4 to 12. The short ages are
// drawn per seed, and with them the model holds urgent reads to the normal
// read bound only, because the urgent budget assumes the reset ages.
function automatic tb_ctrl_t bound_load_settings(bit short_ages);
  tb_ctrl_t settings;
  settings                = ctrl_defaults();
  settings.page_policy0   = seed % 3;
  settings.page_policy1   = settings.page_policy0;
  settings.urgent_port    = 2;
  settings.urgent_port_en = 1;
  settings.qos_en         = 1;
  settings.qos_thresh     = rng.range(4, 12);
  if (short_ages) begin
    settings.age_write  = rng.range(16, 300);
    settings.age_read   = rng.range(16, 200);
    settings.age_urgent = rng.range(1, 16);
    settings.drain_min  = rng.range(4, 8);
  end
  $display("CONFIG page policy %0d, qos_thresh %0d, AGE urgent %0d read %0d write %0d, drain_min %0d",
           settings.page_policy0, settings.qos_thresh, settings.age_urgent, settings.age_read,
           settings.age_write, settings.drain_min);
  return settings;
endfunction

// Whole-line INCR burst of 5 to 64 lines inside one pool page
function automatic tb_axi_txn long_burst(int port, bit write);
  tb_axi_txn txn;
  int        lines;
  lines     = traffic.rng.range(5, 64);
  txn       = new();
  txn.port  = port;
  txn.write = write;
  txn.id    = 8'(traffic.rng.below(traffic.id_count));
  txn.burst = BurstIncr;
  txn.size  = 3'd5;
  txn.len   = 2 * lines;
  txn.addr  = {traffic.pages[traffic.rng.below(traffic.pages.size())], 6'h0} +
      36'(64 * traffic.rng.range(0, 64 - lines));
  if (write) traffic.fill_data(txn, 1'b1);
  txn.build_segments();
  txn.decerr = 1'b0;
  return txn;
endfunction

// A write that overlaps an open write of its own port takes that write's ID
function automatic bit adopt_owner(tb_axi_txn txn);
  if (!txn.write || !model.write_blocked(txn)) return 1'b1;
  foreach (txn.segments[s])
  if (model.owners.exists(txn.segments[s].line) && model.owners[txn.segments[s].line].port == txn.port)
    txn.id = model.owners[txn.segments[s].line].id;
  return !model.write_blocked(txn);
endfunction

// Random burst with AxQOS above the threshold in urgent_pct of the cases
function automatic tb_axi_txn load_burst(int port, int urgent_pct, int long_pct);
  tb_axi_txn txn;
  int        thresh;
  thresh = ctrl.qos_thresh;
  for (int attempt = 0; attempt < 8; attempt++) begin
    if (traffic.rng.chance(long_pct)) begin
      txn = long_burst(port, traffic.rng.chance(traffic.write_pct));
      if (!adopt_owner(txn)) continue;
      load_long_bursts++;
    end else begin
      txn = traffic.make(port);
      if (txn == null) continue;
    end
    if (traffic.rng.chance(urgent_pct)) begin
      txn.qos = 4'(traffic.rng.range(thresh + 1, 15));
      load_qos_urgent++;
    end else begin
      txn.qos = 4'(traffic.rng.range(0, thresh));
    end
    load_bursts++;
    return txn;
  end
  return null;
endfunction

// Pool of filled pages for the random traffic
task automatic load_pool(int count, ref bit [29:0] pages[$]);
  pick_pages(count, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
endtask

task automatic report_bounds();
  $display("MEASURE writes: %0d checked, max %0d cycles from last W to B, least margin %0d (%0d cycles against a bound of %0d)",
           model.writes_checked, model.max_write_latency, model.min_write_margin,
           model.write_margin_latency, model.write_margin_bound);
  $display("MEASURE normal reads: %0d reads checked in all, least margin %0d (%0d cycles from entry against a bound of %0d)",
           model.reads_checked, model.min_read_margin, model.read_margin_latency,
           model.read_margin_bound);
  $display("MEASURE bursts: %0d, %0d of 5 to 64 lines, %0d with AxQOS above the threshold, %0d urgent one-line reads",
           load_bursts, load_long_bursts, load_qos_urgent, model.urgent_reads);
  if (model.urgent_checked)
    $display("MEASURE urgent reads: max %0d cycles, largest bound %0d, least margin %0d",
             model.max_urgent_latency, model.max_urgent_bound, model.min_urgent_margin);
  report_dfi_use(test_name);
endtask

// =============================================================================
// write_bound_urgent
// =============================================================================

// The seed draws the page policy, the threshold and, unless +RESET_AGES,
// the shortened ages
task automatic test_write_bound_urgent();
  /*verilator no_inline_task*/
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  tb_axi_txn           txn;
  int                  cycles;
  int unsigned         fill_writes;

  max_cycles = 600_000;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 24_000;
  settings = bound_load_settings(!$test$plusargs("RESET_AGES"));
  start(ddr4_3200(), settings);
  load_pool(8, pages);
  fill_writes = model.writes_checked;

  // Four ports, 40% writes, up to 16 bursts open each
  traffic.write_pct = 40;
  random_pace(40, 30);
  for (int cycle = 0; cycle < cycles; cycle++) begin
    foreach (master[p]) begin
      if (master[p].outstanding() >= 16) continue;
      txn = load_burst(p, 20, 15);
      if (txn != null) master[p].submit(txn);
    end
    @(posedge clk);
  end
  wait_idle();

  report_bounds();
  if (model.writes_checked - fill_writes < 100 || load_long_bursts < 20 || load_qos_urgent < 50)
    tb_log::error($sformatf("load too light: %0d writes, %0d long bursts, %0d AxQOS-urgent bursts",
                            model.writes_checked - fill_writes, load_long_bursts,
                            load_qos_urgent));
endtask

// =============================================================================
// read_bound_urgent
// =============================================================================

// Port 2 keeps 16 one-line urgent reads open (+STREAM_OPEN), with no gaps
// and R always ready, while the other ports run the random load with 20%
// writes
task automatic test_read_bound_urgent();
  /*verilator no_inline_task*/
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  bit           [29:0] line;
  tb_axi_txn           txn;
  int                  cycles;
  int                  stream;
  int                  stream_open;
  int unsigned         fill_reads;

  max_cycles = 600_000;
  if (!$value$plusargs("STREAM_OPEN=%d", stream_open)) stream_open = 16;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 24_000;
  settings = bound_load_settings(!$test$plusargs("RESET_AGES"));
  start(ddr4_3200(), settings);
  load_pool(8, pages);
  fill_reads = model.reads_checked;

  traffic.write_pct = 20;
  random_pace(40, 30);
  master[2].set_pace(0, 100);
  stream = 0;
  for (int cycle = 0; cycle < cycles; cycle++) begin
    foreach (master[p]) begin
      if (p == 2) continue;
      if (master[p].outstanding() >= 16) continue;
      txn = load_burst(p, 10, 15);
      if (txn != null) master[p].submit(txn);
    end
    if (master[2].outstanding() < stream_open) begin
      line = pages[rng.below(pages.size())] + 30'(rng.below(64));
      master[2].submit(line_txn(1'b0, line, '0, '1, 8'(rng.below(4))));
      stream++;
    end
    @(posedge clk);
  end
  wait_idle();

  report_bounds();
  $display("MEASURE urgent stream: %0d one-line reads on port 2 in %0d cycles", stream, cycles);
  if (model.reads_checked - fill_reads < 500 || stream < cycles / 100 || load_long_bursts < 20)
    tb_log::error($sformatf("load too light: %0d reads, %0d urgent stream reads, %0d long bursts",
                            model.reads_checked - fill_reads, stream, load_long_bursts));
endtask

// =============================================================================
// scrub_rate_load
// =============================================================================

// Visits of the scrubber to a range, from the DFI log. Every RD of a range
// line is located by the ACT that opened its bank. The old-data read of a
// scrub writeback follows its scrub read within the write bound, and the
// scrubber returns to a line only after a whole pass, so RDs of one line
// less than six intervals apart count as one visit.
function automatic int scrub_visits(bit [29:0] first, int count, int interval, longint first_cycle,
                                    longint last_cycle);
  int        open_row [2][16];
  longint    last_read[$];
  tb_daddr_t where    [$];
  tb_cmd_t   cmd;
  longint    cycle;
  int        visits;
  foreach (open_row[r, k]) open_row[r][k] = -1;
  for (int k = 0; k < count; k++) begin
    where.push_back(map.decode(first + 30'(k)));
    last_read.push_back(-1);
  end
  visits = 0;
  foreach (u_mon.log_cmds[i]) begin
    cmd   = u_mon.log_cmds[i].cmd;
    cycle = u_mon.log_cmds[i].cycle;
    if (cmd.kind == CmdAct) open_row[cmd.rank&1][4*cmd.bg+cmd.ba] = cmd.row;
    if (!is_read(cmd.kind) || cycle < first_cycle || cycle > last_cycle) continue;
    foreach (where[k]) begin
      if (cmd.rank != where[k].rank || cmd.bg != where[k].bg || cmd.ba != where[k].ba) continue;
      if (open_row[cmd.rank&1][4*cmd.bg+cmd.ba] != where[k].row || (cmd.col >> 3) != where[k].col)
        continue;
      if (last_read[k] < 0 || cycle - last_read[k] > 6 * interval) visits++;
      last_read[k] = cycle;
    end
  end
  return visits;
endfunction

// Twelve lines, each with one flipped bit unless +READS_ONLY, which also
// leaves the lines clean and turns every burst into a read
task automatic test_scrub_rate_load();
  /*verilator no_inline_task*/
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  bit           [29:0] first;
  tb_axi_txn           txn;
  int                  cycles;
  int                  interval;
  int                  lines;
  int                  visits;
  int                  due;
  int                  refreshes;
  longint              enabled;
  longint              stopped;
  bit                  reads_only;

  max_cycles = 600_000;
  reads_only = $test$plusargs("READS_ONLY");
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 21_000;
  settings              = ctrl_defaults();
  settings.page_policy0 = seed % 3;
  settings.page_policy1 = settings.page_policy0;
  settings.age_scrub    = 16;
  start(ddr4_3200(), settings);

  // Scrub page kept out of the traffic pool
  pick_pages(7, pages);
  first = pages.pop_back() + 30'(rng.below(52));
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  lines = 12;
  for (int k = 0; k < lines; k++) begin
    preset_line(first + 30'(k));
    if (!reads_only) backdoor_flip(first + 30'(k), rng.below(8), rng.below(72));
  end
  wait_quiet(100, 20000);

  // The rule covers intervals above AGE.scrub + 1026
  interval = rng.range(1043, 1216);
  u_mon.log_cmds.delete();
  u_mon.log_on = 1'b1;
  set_scrub(first, first + 30'(lines - 1), interval, 1'b1);
  enabled = longint'(tb_log::cycle);

  traffic.write_pct = reads_only ? 0 : 60;
  random_pace(40, 30);
  for (int cycle = 0; cycle < cycles; cycle++) begin
    foreach (master[p]) begin
      if (master[p].outstanding() >= 24) continue;
      txn = traffic.make(p);
      if (txn != null) master[p].submit(txn);
    end
    @(posedge clk);
  end
  stopped = longint'(tb_log::cycle);
  set_scrub(first, first + 30'(lines - 1), interval, 1'b0);
  wait_idle();
  wait_quiet(100, 20000);
  u_mon.log_on = 1'b0;

  // A read due at k intervals after the enable completes within the normal
  // read bound taken with AGE.scrub, plus tRFC for each REF meanwhile
  refreshes = 0;
  foreach (u_mon.log_cmds[i])
  if (u_mon.log_cmds[i].cmd.kind == CmdRef && u_mon.log_cmds[i].cycle >= enabled &&
      u_mon.log_cmds[i].cycle <= stopped)
    refreshes++;
  due    = int'((stopped - enabled - settings.age_scrub - 1026 - longint'(model.rfc_cycles) * refreshes) /
                interval);
  visits = scrub_visits(first, lines, interval, enabled, stopped);
  $display("MEASURE scrub reads: %0d where %0d were due, %0d cycles, interval %0d, AGE.scrub %0d, %0d REF",
           visits, due, stopped - enabled, interval, settings.age_scrub, refreshes);
  if (due < 10) tb_log::error($sformatf("scrub window holds only %0d due reads", due));
  if (visits < due)
    tb_log::error($sformatf(
                  "scrubber read %0d lines in %0d cycles, %0d due at one every %0d cycles",
                  visits,
                  stopped - enabled,
                  due,
                  interval
                  ));
  report_bounds();
endtask
