// =============================================================================
// tb_tests_update.svh : long DFI updates and STATUS.quiesced
// =============================================================================

// =============================================================================
// Update watcher
// =============================================================================

bit     updates_on;
bit     updates_ctrl_req_last;
bit     updates_ctrl_ack_last;
bit     updates_phy_req_last;
bit     updates_phy_ack_last;
longint updates_ctrl_rise;
longint updates_ctrl_ack_rise;
longint updates_phy_rise;
longint updates_phy_ack_rise;
longint updates_ctrl_first;
longint updates_phy_first;
int     updates_ctrl_count;
int     updates_ctrl_acked;
int     updates_ctrl_longest;
int     updates_ctrl_ack_longest;
int     updates_phy_count;
int     updates_phy_longest;
int     updates_phy_wait_longest;
int     updates_busy_phases;
int     updates_refs_after;
longint updates_last_fall;

function automatic void updates_step();
  longint  now;
  tb_cmd_t cmd;
  now = longint'(tb_log::cycle);

  // Commands on the DFI while an update is open
  if (dfi_ctrlupd_req || dfi_phyupd_ack)
    for (int p = 0; p < 4; p++) if (dfi_cs_n[p] != 2'b11) updates_busy_phases++;

  // REF in the first interval of the mode after an update
  if (updates_last_fall >= 0 && now - updates_last_fall <= refresh_interval_nck() / 4)
    for (int p = 0; p < 4; p++) begin
      cmd = u_mon.decode(p);
      if (cmd.kind == CmdRef) updates_refs_after++;
    end

  // Controller update
  if (dfi_ctrlupd_req && !updates_ctrl_req_last) begin
    updates_ctrl_rise = now;
    if (updates_ctrl_first < 0) updates_ctrl_first = now;
    updates_ctrl_count++;
  end
  if (dfi_ctrlupd_ack && !updates_ctrl_ack_last) begin
    updates_ctrl_ack_rise = now;
    updates_ctrl_acked++;
  end
  if (!dfi_ctrlupd_ack && updates_ctrl_ack_last && now - updates_ctrl_ack_rise > updates_ctrl_ack_longest)
    updates_ctrl_ack_longest = int'(now - updates_ctrl_ack_rise);
  if (!dfi_ctrlupd_req && updates_ctrl_req_last) begin
    if (now - updates_ctrl_rise > updates_ctrl_longest)
      updates_ctrl_longest = int'(now - updates_ctrl_rise);
    updates_last_fall = now;
  end

  // PHY update
  if (dfi_phyupd_req && !updates_phy_req_last) begin
    updates_phy_rise = now;
    if (updates_phy_first < 0) updates_phy_first = now;
  end
  if (dfi_phyupd_ack && !updates_phy_ack_last) begin
    updates_phy_ack_rise = now;
    updates_phy_count++;
    if (now - updates_phy_rise > updates_phy_wait_longest)
      updates_phy_wait_longest = int'(now - updates_phy_rise);
  end
  if (!dfi_phyupd_ack && updates_phy_ack_last) begin
    if (now - updates_phy_ack_rise > updates_phy_longest)
      updates_phy_longest = int'(now - updates_phy_ack_rise);
    updates_last_fall = now;
  end

  updates_ctrl_req_last = dfi_ctrlupd_req;
  updates_ctrl_ack_last = dfi_ctrlupd_ack;
  updates_phy_req_last  = dfi_phyupd_req;
  updates_phy_ack_last  = dfi_phyupd_ack;
endfunction

always @(negedge clk) if (rst_n && updates_on) updates_step();

task automatic updates_begin();
  updates_ctrl_req_last    = dfi_ctrlupd_req;
  updates_ctrl_ack_last    = dfi_ctrlupd_ack;
  updates_phy_req_last     = dfi_phyupd_req;
  updates_phy_ack_last     = dfi_phyupd_ack;
  updates_ctrl_first       = -1;
  updates_phy_first        = -1;
  updates_ctrl_count       = 0;
  updates_ctrl_acked       = 0;
  updates_ctrl_longest     = 0;
  updates_ctrl_ack_longest = 0;
  updates_phy_count        = 0;
  updates_phy_longest      = 0;
  updates_phy_wait_longest = 0;
  updates_busy_phases      = 0;
  updates_refs_after       = 0;
  updates_last_fall        = -1;
  updates_on               = 1'b1;
endtask

function automatic void updates_summary();
  $display(
      "MEASURE controller updates %0d (%0d acknowledged), request high up to %0d cycles, acknowledge up to %0d",
      updates_ctrl_count, updates_ctrl_acked, updates_ctrl_longest, updates_ctrl_ack_longest);
  $display(
      "MEASURE PHY updates %0d, acknowledge up to %0d cycles after the request, held up to %0d cycles",
      updates_phy_count, updates_phy_wait_longest, updates_phy_longest);
  $display("MEASURE command phases during an update %0d, REF in the interval after an update %0d",
           updates_busy_phases, updates_refs_after);
  if (updates_busy_phases != 0)
    tb_log::error($sformatf("%0d DFI phases carried a command during an update",
                            updates_busy_phases));
endfunction

// Waits until the PHY has dropped its request and the acknowledge has fallen
task automatic wait_phyupd_done(int limit);
  int waited;
  waited = 0;
  while ((!u_phy.phyupd_idle() || dfi_phyupd_req || dfi_phyupd_ack) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit) tb_log::error($sformatf("PHY update still open after %0d cycles", limit));
endtask

function automatic int update_ref_mode();
  int mode;
  if (!$value$plusargs("REF_MODE=%d", mode)) mode = 1;
  return mode;
endfunction

function automatic bit masters_busy();
  foreach (master[p]) if (!master[p].idle()) return 1'b1;
  return 1'b0;
endfunction

// =============================================================================
// upd_phy_hold
// =============================================================================

// Two ranks, reset values otherwise, no AXI traffic. The first request comes
// in the cycle after initialization, while both idle ranks pull in their REF.
task automatic test_upd_phy_hold();
  /*verilator no_inline_task*/
  tb_dram_cfg_t cfg;
  int           hold;
  int           updates;
  int           gap;
  longint       started;

  if (!$value$plusargs("HOLD=%d", hold)) hold = 4000;
  if (!$value$plusargs("UPDATES=%d", updates)) updates = 4;
  max_cycles = 200_000;
  cfg        = maint_cfg(update_ref_mode(), 12480, 1'b1);
  start(cfg, ctrl_defaults());
  watch_begin();
  updates_begin();
  u_phy.set_update_hold(hold, hold, 4, 16);

  started = longint'(tb_log::cycle);
  for (int k = 0; k < updates; k++) begin
    u_phy.request_phyupd();
    wait_phyupd_done(hold + 4096 + 64);
    gap = rng.range(1, int'(refresh_interval_nck() / 4));
    wait_cycles(gap);
  end
  wait_cycles(2 * int'(refresh_interval_nck() / 4));

  $display("MEASURE %0d PHY updates held %0d cycles each in %0d cycles, refresh %0dx",
           updates, hold, longint'(tb_log::cycle) - started, cfg.ref_mode);
  updates_summary();
  if (updates_phy_count != updates)
    tb_log::error($sformatf("%0d PHY updates acknowledged, %0d requested", updates_phy_count,
                            updates));
  if (updates_phy_longest < hold)
    tb_log::error($sformatf("dfi_phyupd_ack held at most %0d cycles, the PHY held %0d",
                            updates_phy_longest, hold));
  check_refresh_totals();
endtask

// =============================================================================
// upd_phy_longest
// =============================================================================

// Longest handshake of the specification, postpone limit less one interval
function automatic int longest_handshake();
  return (refresh_limit() - 1) * int'(refresh_interval_nck() / 4);
endfunction

// Two ranks with pull-in off, so no device is ahead when an update starts.
// Random bursts to both ranks end just before each request. The PHY holds
// its request for the longest handshake of the mode less four cycles,
// because the acknowledge stays high until the falling request has reached
// the controller.
task automatic test_upd_phy_longest();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  int                  hold;
  int                  updates;

  if (!$value$plusargs("UPDATES=%d", updates)) updates = 2;
  max_cycles       = 300_000;
  cfg              = maint_cfg(update_ref_mode(), 12480, 1'b1);
  settings         = ctrl_defaults();
  settings.pull_in = 0;
  start(cfg, settings);
  watch_begin();
  updates_begin();
  hold = longest_handshake() - 4;
  u_phy.set_update_hold(hold, hold, 4, 16);

  pick_rank_pages(2, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  random_pace(10, 60);

  for (int k = 0; k < updates; k++) begin
    run_random_for(4'b1111, rng.range(200, 2000), 8);
    u_phy.request_phyupd();
    wait_phyupd_done(hold + 4096 + 64);

    // Room for the postponed REF before the next update
    wait_cycles(refresh_limit() * model.rfc_cycles + rng.range(100, int'(refresh_interval_nck() / 4)));
  end
  wait_cycles(2 * int'(refresh_interval_nck() / 4));

  $display("MEASURE %0d PHY updates, acknowledge high up to %0d cycles, longest handshake %0d cycles (%0d intervals of %0d nCK)",
           updates_phy_count, updates_phy_longest, longest_handshake(), refresh_limit() - 1,
           refresh_interval_nck());
  updates_summary();
  if (updates_phy_count != updates)
    tb_log::error($sformatf("%0d PHY updates acknowledged, %0d requested", updates_phy_count,
                            updates));
  if (updates_phy_longest < hold)
    tb_log::error($sformatf("dfi_phyupd_ack held at most %0d cycles, the PHY held %0d",
                            updates_phy_longest, hold));
  check_refresh_totals();
endtask

// =============================================================================
// upd_ctrl_hold
// =============================================================================

// One rank, reset values otherwise. The PHY holds its acknowledge for 3000 to
// 4000 cycles. The first request is placed early by a short interval, so it
// falls among the pulled-in REF after initialization.
task automatic test_upd_ctrl_hold();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  bit           [29:0] pages    [$];
  int                  interval;
  int                  updates;
  int                  waited;

  if (!$value$plusargs("UPDATES=%d", updates)) updates = 4;
  max_cycles = 200_000;
  interval   = 6000;
  cfg        = maint_cfg(update_ref_mode(), 12480, 1'b0);
  start(cfg, ctrl_defaults());
  watch_begin();
  updates_begin();
  u_phy.set_update_hold(4, 16, 3000, 4000);

  // First request soon after initialization
  reg_write(RegCtrlupd, {1'b1, 7'h0, 24'd200});
  waited = 0;
  while (!dfi_ctrlupd_req && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (!dfi_ctrlupd_req) tb_log::error("no dfi_ctrlupd_req within 2000 cycles of CTRLUPD.enable");
  reg_write(RegCtrlupd, {1'b1, 7'h0, 24'(interval)});

  // Further updates on an idle bus
  waited = 0;
  while (updates_ctrl_acked < updates && waited < updates * (interval + 4200)) begin
    @(posedge clk);
    waited++;
  end
  while (dfi_ctrlupd_req) @(posedge clk);
  reg_write(RegCtrlupd, {1'b0, 7'h0, 24'(interval)});
  wait_cycles(40);
  while (dfi_ctrlupd_req) @(posedge clk);

  // Traffic once the updates are over
  pick_pages(2, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  run_random(4'b1111, 40, 4);
  wait_cycles(int'(refresh_interval_nck() / 4));

  updates_summary();
  if (updates_ctrl_acked < updates)
    tb_log::error($sformatf("%0d controller updates acknowledged, %0d expected",
                            updates_ctrl_acked, updates));
  if (updates_ctrl_ack_longest < 3000)
    tb_log::error($sformatf("dfi_ctrlupd_ack high at most %0d cycles, the PHY held 3000 or more",
                            updates_ctrl_ack_longest));
  if (updates_ctrl_longest < updates_ctrl_ack_longest)
    tb_log::error($sformatf("dfi_ctrlupd_req high %0d cycles, shorter than the acknowledge (%0d)",
                            updates_ctrl_longest, updates_ctrl_ack_longest));
  check_refresh_totals();
endtask

// =============================================================================
// rand_updates
// =============================================================================

// Random bursts on four ports with PHY updates every 300 to 1500 cycles and
// controller updates every 2500, each held up to 200 cycles. Longer holds
// would break the normal read bound, which has no update term.
task automatic test_rand_updates();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  int                  cycles;

  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 30000;
  max_cycles            = 400_000;
  cfg                   = maint_cfg(1, 12480, seed % 2 == 1);
  settings              = ctrl_defaults();
  settings.page_policy0 = seed % 3;
  settings.page_policy1 = settings.page_policy0;
  start(cfg, settings);
  watch_begin();
  updates_begin();

  pick_rank_pages(3, pages);
  pages.push_back(next_row_page(pages[0]));
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);

  u_phy.set_update_hold(4, 200, 4, 200);
  reg_write(RegCtrlupd, {1'b1, 7'h0, 24'd2500});
  u_phy.enable_phyupd(300, 1500);
  random_pace(20, 50);
  run_random_for(4'b1111, cycles, 8);
  u_phy.disable_phyupd();
  reg_write(RegCtrlupd, {1'b0, 7'h0, 24'd2500});
  wait_phyupd_done(4096 + 256);
  while (dfi_ctrlupd_req) @(posedge clk);
  wait_quiet(100);

  updates_summary();
  if (updates_ctrl_acked < cycles / 2500 - 2)
    tb_log::error($sformatf("%0d controller updates acknowledged, at least %0d expected",
                            updates_ctrl_acked, cycles / 2500 - 2));
  if (updates_phy_count < cycles / 1500 - 2)
    tb_log::error($sformatf("%0d PHY updates, at least %0d expected", updates_phy_count,
                            cycles / 1500 - 2));
  check_refresh_totals();
  report_events();
endtask

// =============================================================================
// status_quiesced
// =============================================================================

localparam bit [31:0] StatusIdle = 32'h26;

int quiesced_polls_clear;
int quiesced_polls_set;
int quiesced_must_clear;

// Every poll over the whole span must read exactly the idle value
task automatic quiesced_idle(int cycles, string when);
  bit [31:0] status;
  longint    end_cycle;
  int        wrong;
  int        polls;
  end_cycle = longint'(tb_log::cycle) + cycles;
  wrong = 0;
  polls = 0;
  while (longint'(tb_log::cycle) < end_cycle) begin
    reg_read(RegStatus, status);
    polls++;
    if (status != StatusIdle) begin
      wrong++;
      if (wrong <= 3)
        tb_log::error($sformatf("STATUS reads %h %s, expected %h", status, when, StatusIdle));
    end
    wait_cycles(rng.range(0, 8));
  end
  $display("MEASURE STATUS %s: %0d polls over %0d cycles, %0d not %h", when, polls, cycles,
           wrong, StatusIdle);
endtask

// Polls until the idle value is read, returns the cycles waited or -1
task automatic quiesced_settle(int limit, output int waited);
  bit [31:0] status;
  longint    from;
  from = longint'(tb_log::cycle);
  do begin
    reg_read(RegStatus, status);
    if (status == StatusIdle) begin
      waited = int'(longint'(tb_log::cycle) - from);
      return;
    end
  end while (longint'(tb_log::cycle) - from < limit);
  waited = -1;
endtask

// Reads accepted at least six cycles before the poll began, less the read
// CAS seen once the poll has ended. A positive count means one read sat in
// the controller through the whole access. Every read goes to its own line.
task automatic quiesced_poll_reads(tb_axi_txn reads[$], longint cas_base);
  bit [31:0] status;
  longint    begun;
  longint    cas;
  int        accepted;
  begun    = longint'(tb_log::cycle);
  accepted = 0;
  foreach (reads[i]) if (reads[i].t_addr >= 0 && reads[i].t_addr + 6 <= begun) accepted++;
  reg_read(RegStatus, status);
  cas = u_mon.counts[CmdRd] + u_mon.counts[CmdRda] - cas_base;
  if (status[5]) quiesced_polls_set++;
  else quiesced_polls_clear++;
  if (longint'(accepted) > cas) begin
    quiesced_must_clear++;
    if (status[5])
      tb_log::error($sformatf("STATUS.quiesced set with %0d reads accepted and %0d read CAS issued",
                              accepted, cas));
  end
endtask

// A line whose B has returned but which the device does not hold yet
function automatic bit line_pending(bit [29:0] line);
  tb_version version;
  version = model.newest(line);
  if (version == null || version.b_cycle < 0) return 1'b0;
  return 576'(backdoor_read(line)) != tb_ecc::encode_line(version.data, version.ue == 8'hFF);
endfunction

task automatic quiesced_poll_writes(bit [29:0] lines[$]);
  bit [31:0] status;
  bit        pending [$];
  bit        held;
  foreach (lines[i]) pending.push_back(line_pending(lines[i]));
  reg_read(RegStatus, status);
  held = 1'b0;
  foreach (lines[i]) if (pending[i] && line_pending(lines[i])) held = 1'b1;
  if (status[5]) quiesced_polls_set++;
  else quiesced_polls_clear++;
  if (held) begin
    quiesced_must_clear++;
    if (status[5]) tb_log::error("STATUS.quiesced set while a written line waits for the device");
  end
endtask

// One rank, reset values. Idle after init, then reads of distinct lines in
// eight rows of four banks, so row misses keep a backlog, then one-line
// writes, each phase followed by idle.
task automatic test_status_quiesced();
  /*verilator no_inline_task*/
  bit        [29:0] pages    [$];
  bit        [29:0] lines    [$];
  bit        [29:0] written  [$];
  tb_axi_txn        reads    [$];
  tb_axi_txn        txn;
  longint           cas_base;
  int               next;
  int               port;
  int               waited;
  int               must_reads;

  max_cycles = 200_000;
  start(ddr4_3200(), ctrl_defaults());
  quiesced_idle(3000, "after init");

  // Rows of the same four banks
  pick_pages(1, pages);
  for (int k = 1; k < 8; k++) pages.push_back(next_row_page(pages[k-1]));
  fill_pages(pages);
  wait_quiet(100);
  quiesced_settle(2000, waited);
  if (waited < 0) tb_log::error("STATUS.quiesced not set within 2000 cycles after the fill");

  // Reads of distinct lines, eight open per port
  foreach (pages[i]) for (int k = 0; k < 64; k++) lines.push_back(pages[i] + 30'(k));
  lines.shuffle();
  quiesced_polls_clear = 0;
  quiesced_polls_set   = 0;
  quiesced_must_clear  = 0;
  cas_base             = u_mon.counts[CmdRd] + u_mon.counts[CmdRda];
  next                 = 0;
  fork
    begin
      while (next < 256) begin
        for (port = 0; port < NumPorts; port++) begin
          if (next < 256 && master[port].outstanding() < 8) begin
            txn = line_txn(1'b0, lines[next], '0, '1, 8'(port));
            reads.push_back(txn);
            master[port].submit(txn);
            next++;
          end
        end
        @(posedge clk);
      end
      wait_idle();
    end
    while (next < 256 || masters_busy()) quiesced_poll_reads(reads, cas_base);
  join
  must_reads = quiesced_must_clear;
  quiesced_settle(64, waited);
  $display("MEASURE reads: %0d polls clear, %0d set, %0d with a read queued, idle value %0d cycles after the last R",
           quiesced_polls_clear, quiesced_polls_set, must_reads, waited);
  if (must_reads < 20)
    tb_log::error($sformatf("only %0d polls found a read queued, at least 20 needed", must_reads));
  if (waited < 0) tb_log::error("STATUS.quiesced not set within 64 cycles after the last R");
  quiesced_idle(1000, "after the reads");

  // One-line writes to the same rows
  quiesced_polls_clear = 0;
  quiesced_polls_set   = 0;
  quiesced_must_clear  = 0;
  lines.shuffle();
  next = 0;
  fork
    begin
      while (next < 128) begin
        for (port = 0; port < NumPorts; port++) begin
          if (next < 128 && master[port].outstanding() < 8) begin
            txn = line_txn(1'b1, lines[next], rng.bits512(), '1, 8'(port));
            written.push_back(lines[next]);
            master[port].submit(txn);
            next++;
          end
        end
        @(posedge clk);
      end
      wait_idle();
    end
    while (next < 128 || masters_busy()) quiesced_poll_writes(written);
  join
  quiesced_settle(4000, waited);
  $display("MEASURE writes: %0d polls clear, %0d set, %0d with a line waiting, idle value %0d cycles after the last B",
           quiesced_polls_clear, quiesced_polls_set, quiesced_must_clear, waited);
  if (quiesced_must_clear < 5)
    tb_log::error($sformatf("only %0d polls found a written line waiting, at least 5 needed",
                            quiesced_must_clear));
  if (waited < 0) tb_log::error("STATUS.quiesced not set within 4000 cycles after the last B");
  foreach (written[i])
    if (line_pending(written[i])) tb_log::error($sformatf("line %h not on the device", written[i]));
  quiesced_idle(1000, "after the writes");
endtask
