// =============================================================================
// tb_tests_alert.svh : CA parity alert and command replay
// =============================================================================

// =============================================================================
// ALERT_n sampler
// =============================================================================

localparam bit [11:0] RegAlertLog = 12'h0E4;

longint    alert_falls       [$];
int        alert_writes_open [$];
tb_axi_txn alert_reads       [$];
bit        alert_was_high = 1'b1;
int        alert_window = 10;
bit        alert_traffic_on;
bit        alert_track_banks;
int        alert_open_banks  [longint];

// One entry per fall of ALERT_n, in monitor cycles
always @(negedge clk) begin
  int open;
  if (alert_track_banks) begin
    open = 0;
    foreach (u_phy.model.chan.open[r, k]) open += u_phy.model.chan.open[r][k];
    alert_open_banks[longint'(tb_log::cycle)] = open;
  end
  if (!rst_n) begin
    alert_was_high = 1'b1;
  end else if (dfi_alert_n === 4'hF) begin
    alert_was_high = 1'b1;
  end else if (alert_was_high && !$isunknown(dfi_alert_n)) begin
    alert_was_high = 1'b0;
    open = 0;
    foreach (master[p]) open += master[p].writes_open;
    alert_falls.push_back(longint'(tb_log::cycle));
    model.note_alert(longint'(tb_log::cycle));
    alert_writes_open.push_back(open);
    tb_log::info($sformatf("ALERT_n low, %0d writes open", open));
  end
end

// =============================================================================
// Common steps
// =============================================================================

// The testbench PHY has no command or alert delay
function automatic int alert_window_for(tb_dram_cfg_t cfg);
  return (cfg.par_unknown + cfg.par_alert_on + 3) / 4 + 2;
endfunction

// ALERT is locked once init starts, so it is written ahead of the image
task automatic alert_start(tb_dram_cfg_t cfg, tb_ctrl_t settings, int retry = 3);
  bit [31:0] value;
  alert_window = alert_window_for(cfg);
  void'($value$plusargs("ALERT_WINDOW=%d", alert_window));
  value        = {20'h0, 4'(retry), 8'(alert_window)};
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
  $display("CONFIG tCK %0d ps, ALERT.window %0d, ALERT.retry %0d, ranks %0d", cfg.tck_ps,
           alert_window, retry, 1 + cfg.two_ranks);
endtask

function automatic bit [29:0] alert_line(int rank, int bg, int ba, int row, int col);
  bit [29:0] line;
  line = (30'(row) << (map.two_ranks ? 12 : 11)) | (30'(ba) << 9) | (30'(col) << 2) | 30'(bg);
  if (map.two_ranks) line |= 30'(rank) << 11;
  return line;
endfunction

function automatic int alert_code(tb_cmd_e kind);
  case (kind)
    CmdRd, CmdRda: return 1;
    CmdWr, CmdWra: return 2;
    CmdAct:        return 3;
    CmdPre:        return 4;
    CmdPrea:       return 5;
    CmdRef:        return 6;
    CmdMrs:        return 7;
    CmdZqcs:       return 8;
    CmdZqcl:       return 9;
    CmdPde:        return 10;
    CmdPdx:        return 11;
    CmdSre:        return 12;
    CmdSrx:        return 13;
    default:       return 0;
  endcase
endfunction

task automatic wait_alert(int count, int limit, output longint sample);
  int waited;
  waited = 0;
  while (alert_falls.size() < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (alert_falls.size() < count) begin
    tb_log::error($sformatf("ALERT_n %0d not seen within %0d cycles", count, limit));
    sample = -1;
  end else begin
    sample = alert_falls[count-1];
  end
endtask

task automatic wait_alert_count(int expected, int limit = 4000);
  bit [31:0] count;
  int        waited;
  waited = 0;
  reg_read(RegAlertCnt, count);
  while (count < expected && waited < limit) begin
    wait_cycles(16);
    waited += 16;
    reg_read(RegAlertCnt, count);
  end
  if (count != 32'(expected))
    tb_log::error($sformatf("ALERT_CNT reads %0d, expected %0d", count, expected));
endtask

// Waits for the next MRS on the DFI, then corrupts the command after it.
// The MRS is still ahead of the PHY when the monitor shows it, so it takes
// the skip of one.
task automatic corrupt_after_mrs(int limit = 4000);
  longint mrs_seen;
  int     waited;
  mrs_seen = u_mon.counts[CmdMrs];
  waited   = 0;
  while (u_mon.counts[CmdMrs] == mrs_seen && waited < limit) begin
    @(negedge clk);
    #1;
    waited++;
  end
  if (u_mon.counts[CmdMrs] == mrs_seen) begin
    tb_log::error("no MRS seen during recovery");
    return;
  end
  u_phy.corrupt_parity_next(CmdAny, 1);
endtask

// =============================================================================
// Expected log from the DFI command log
// =============================================================================

function automatic void show_window(longint sample);
  longint cycle;
  foreach (u_mon.log_cmds[i]) begin
    cycle = u_mon.log_cmds[i].cycle;
    if (cycle < sample - alert_window) continue;
    if (cycle > sample + 4) break;
    $display("  DFI cycle %0d (S + %0d): %s", cycle, cycle - sample,
             cmd_text(u_mon.log_cmds[i].cmd));
  end
endfunction

function automatic int window_records(longint sample);
  int     records;
  longint last;
  records = 0;
  last    = -1;
  foreach (u_mon.log_cmds[i]) begin
    if (u_mon.log_cmds[i].cycle < sample + 2 - alert_window) continue;
    if (u_mon.log_cmds[i].cycle > sample + 2) break;
    if (u_mon.log_cmds[i].cycle != last) records++;
    last = u_mon.log_cmds[i].cycle;
  end
  return records;
endfunction

// A bundle picked in cycle S is in issue in M = S + 1 and on the DFI in
// S + 2, so the records lost at sample S went out in cycles S + 2 - W to
// S + 2. The pick of M is halted, and the first recovery command reaches
// the DFI in S + 52 at the earliest, so a bundle on the DFI from S + 3 to
// S + 51 is reported, and counted as lost because it follows the alert.
task automatic check_alert_log(longint sample, int alerts, bit [1:0] rank_mask,
                               int expected_lost = -1);
  bit      [31:0] log_value;
  int             records;
  int             leaked;
  longint         last;
  longint         first_cycle;
  longint         cycle;
  bit      [ 1:0] ranks;
  bit             first_ok;
  string          first_text;

  show_window(sample);
  records     = 0;
  leaked      = 0;
  last        = -1;
  first_cycle = -1;
  ranks       = '0;
  foreach (u_mon.log_cmds[i]) begin
    cycle = u_mon.log_cmds[i].cycle;
    if (cycle < sample - alert_window) continue;
    if (cycle > sample + 51) break;
    if (cycle < sample + 2 - alert_window) continue;
    if (cycle != last) begin
      records++;
      if (cycle > sample + 2) leaked++;
    end
    if (cycle > sample + 2)
      tb_log::error($sformatf(
                    "%s on the DFI in cycle S + %0d, the pick of S + 1 must be halted",
                    cmd_text(u_mon.log_cmds[i].cmd),
                    cycle - sample
                    ));
    if (first_cycle < 0) first_cycle = cycle;
    last = cycle;
    ranks[u_mon.log_cmds[i].cmd.rank] = 1'b1;
  end

  reg_read(RegAlertLog, log_value);
  first_ok   = 1'b0;
  first_text = "";
  foreach (u_mon.log_cmds[i]) begin
    if (u_mon.log_cmds[i].cycle != first_cycle) continue;
    first_text = {first_text, " ", cmd_name(u_mon.log_cmds[i].cmd.kind)};
    if (alert_code(u_mon.log_cmds[i].cmd.kind) == int'(log_value[19:16])) first_ok = 1'b1;
  end
  $display("RESULT ALERT_LOG %h: lost %0d, ranks %b, alerts %0d, first %0d (DFI: %0d bundles, %0d after S + 2, first%s)",
           log_value, log_value[5:0], log_value[9:8], log_value[15:12], log_value[19:16], records,
           leaked, first_text);

  if (expected_lost < 0 && alerts == 1) expected_lost = records;
  if (expected_lost >= 0 && int'(log_value[5:0]) != expected_lost)
    tb_log::error($sformatf(
                  "ALERT_LOG.lost %0d, expected %0d", log_value[5:0], expected_lost));
  if (alerts == 1 && !first_ok)
    tb_log::error($sformatf(
                  "ALERT_LOG.first %0d is none of the first lost bundle:%s",
                  log_value[19:16],
                  first_text
                  ));
  if (int'(log_value[15:12]) != alerts)
    tb_log::error($sformatf("ALERT_LOG.alerts %0d, expected %0d", log_value[15:12], alerts));
  if ((log_value[9:8] & ranks) != ranks || (log_value[9:8] & ~rank_mask) != 0)
    tb_log::error($sformatf(
                  "ALERT_LOG.ranks %b, window ranks %b, configured %b",
                  log_value[9:8],
                  ranks,
                  rank_mask
                  ));
endtask

// Status after every recovery completed
task automatic check_alert_end(int alerts, int parity_errors);
  bit [31:0] value;
  if (u_phy.parity_error_count() != parity_errors)
    tb_log::error($sformatf(
                  "devices saw %0d parity errors, %0d were injected",
                  u_phy.parity_error_count(),
                  parity_errors
                  ));
  reg_expect(RegAlertCnt, 32'(alerts), "ALERT_CNT at the end");
  reg_read(RegStatus, value);
  if (value[3]) tb_log::error("STATUS.fatal set after completed recoveries");
  reg_read(RegIntStatus, value);
  if (!value[2] || value[3])
    tb_log::error($sformatf("INT_STATUS %h, expected alert set and fatal clear", value));
  reg_expect(RegEccUeCnt, 32'h0, "ECC_UE_CNT, lost lines must be dropped");
  reg_expect(RegEccCeCnt, 32'h0, "ECC_CE_CNT, lost lines must be dropped");
endtask

// Every line the model knows must be in the device as last written
task automatic check_lines(bit [29:0] lines[$]);
  foreach (lines[i]) if (model.known(lines[i])) wait_in_dram(lines[i], 200);
endtask

function automatic void page_lines(bit [29:0] pages[$], ref bit [29:0] lines[$]);
  foreach (pages[i]) for (int k = 0; k < 64; k++) lines.push_back(pages[i] + 30'(k));
endfunction

// =============================================================================
// Traffic
// =============================================================================

task automatic alert_random_traffic(bit [NumPorts-1:0] ports, int max_open);
  tb_axi_txn txn;
  while (alert_traffic_on) begin
    foreach (master[p]) begin
      if (ports[p] && master[p].outstanding() < max_open) begin
        txn = traffic.make(p);
        if (txn != null) master[p].submit(txn);
      end
    end
    @(posedge clk);
  end
endtask

// Whole-line reads anywhere in the pool, writes only to the lines of the
// own port under ID 0, so no write waits for another port
task automatic alert_line_traffic(bit [29:0] lines[$], int write_pct, int max_open);
  tb_axi_txn txn;
  int        pick;
  while (alert_traffic_on) begin
    foreach (master[p]) begin
      if (master[p].outstanding() < max_open && !rng.chance(30)) begin
        pick = rng.below(lines.size());
        if (rng.chance(write_pct)) begin
          pick = pick - pick % NumPorts + p;
          if (pick >= lines.size()) pick = p;
          txn = line_txn(1'b1, lines[pick], rng.bits512(), '1, 8'h0);
        end else begin
          txn = line_txn(1'b0, lines[pick], '0, '1, 8'(1 + rng.below(3)));
          alert_reads.push_back(txn);
        end
        master[p].submit(txn);
      end
    end
    @(posedge clk);
  end
endtask

task automatic alert_stop_traffic();
  alert_traffic_on = 1'b0;
  wait_cycles(2);
  wait_idle();
  wait_quiet(200);
endtask

// Pool of test_random with two pages that share banks for row misses
task automatic alert_pool(ref bit [29:0] pages[$]);
  pick_pages(4, pages);
  pages.push_back(next_row_page(pages[0]));
  pages.push_back(next_row_page(pages[1]));
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
endtask

// =============================================================================
// alert_basic
// =============================================================================

task automatic test_alert_basic();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages     [$];
  bit           [29:0] lines     [$];
  tb_cmd_e             kinds     [4] = '{CmdRd, CmdWr, CmdAct, CmdPre};
  tb_cmd_e             kind;
  int                  count;
  longint              sample;

  max_cycles            = 400_000;
  cfg                   = ddr4_3200();
  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.page_policy1 = 0;
  alert_start(cfg, settings);
  alert_pool(pages);
  page_lines(pages, lines);

  random_pace(30, 40);
  count            = rng.range(1, 4);
  alert_traffic_on = 1'b1;
  fork
    alert_random_traffic(4'b1111, 8);
  join_none

  for (int i = 0; i < count; i++) begin
    wait_cycles(rng.range(400, 2000));
    kind = kinds[rng.below(4)];
    tb_log::info($sformatf("alert %0d: corrupting %s", i + 1, cmd_name(kind)));
    u_phy.corrupt_parity_next(kind, rng.below(4));
    wait_alert(i + 1, 20000, sample);
    if (sample < 0) break;
    wait_alert_count(i + 1);
    check_alert_log(sample, 1, 2'b01);
  end

  wait_cycles(1000);
  alert_stop_traffic();
  check_lines(lines);
  check_alert_end(count, count);
  $display("RESULT %0d alerts injected, %0d seen", count, alert_falls.size());
endtask

// =============================================================================
// alert_32banks
// =============================================================================

task automatic test_alert_32banks();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] rows      [32];
  bit           [29:0] lines     [$];
  tb_axi_txn           txn;
  int                  port;
  int                  banks_open;
  int                  alerts;
  bit                  hit;
  longint              refreshes;
  longint              sample;

  max_cycles            = 300_000;
  cfg                   = ddr4_3200();
  cfg.two_ranks         = 1;
  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.page_policy1 = 0;
  alert_start(cfg, settings);
  alert_track_banks = 1'b1;

  // One row per bank, four lines per row
  for (int k = 0; k < 32; k++) begin
    rows[k] = alert_line(k / 16, k % 4, (k / 4) % 4, rng.below(1 << 16), rng.below(32) * 4);
    for (int c = 0; c < 4; c++) lines.push_back(rows[k] + 30'(4 * c));
  end
  foreach (master[p]) master[p].set_pace(0, 100);
  foreach (lines[i]) begin
    txn  = line_txn(1'b1, lines[i], rng.bits512(), '1, 8'h0);
    port = (i / 4) % NumPorts;
    while (master[port].outstanding() >= 8) @(posedge clk);
    master[port].submit(txn);
  end
  wait_idle();

  // The idle time before each round lets refresh pull in, so no refresh is
  // due while the rows are open. One that comes anyway closes the rows, and
  // the round is then repeated.
  alerts = 0;
  hit    = 1'b0;
  for (int attempt = 0; attempt < 3 && !hit; attempt++) begin
    wait_quiet(400);
    refreshes = u_mon.counts[CmdRef];
    foreach (rows[k]) master[k%NumPorts].submit(line_txn(1'b0, rows[k]));
    wait_idle();

    // Write burst over every bank
    u_phy.corrupt_parity_next(CmdWr, rng.range(16, 120));
    for (int round = 0; round < 2; round++) begin
      foreach (lines[i]) begin
        txn  = line_txn(1'b1, lines[i], rng.bits512(), '1, 8'h0);
        port = (i / 4) % NumPorts;
        while (master[port].outstanding() >= 16) @(posedge clk);
        master[port].submit(txn);
      end
    end

    wait_alert(alerts + 1, 20000, sample);
    if (sample < 0) break;
    alerts++;
    banks_open = alert_open_banks[u_phy.model.corrupted_t[alerts-1]/4];
    $display("RESULT failing WR met %0d open banks, %0d writes open at the alert", banks_open,
             alert_writes_open[alerts-1]);
    if (alert_writes_open[alerts-1] == 0) tb_log::error("no write in flight at the alert");
    if (banks_open == 32) hit = 1'b1;
    else if (u_mon.counts[CmdRef] == refreshes)
      tb_log::error($sformatf("%0d banks open at the alert without a refresh", banks_open));
    wait_alert_count(alerts);
    check_alert_log(sample, 1, 2'b11);
    wait_idle();
  end
  if (!hit) tb_log::error("no alert met all 32 banks open");

  // Read back after recovery
  foreach (lines[i]) begin
    port = rng.below(NumPorts);
    while (master[port].outstanding() >= 8) @(posedge clk);
    master[port].submit(line_txn(1'b0, lines[i]));
  end
  wait_idle();
  wait_quiet(200);
  check_lines(lines);
  check_alert_end(alerts, alerts);
endtask

// =============================================================================
// alert_1600
// =============================================================================

// Lost reads must not return data before the alert. A read is matched to its
// CAS by address, and only where exactly one outstanding read fits.
function automatic int check_lost_reads(longint sample, tb_axi_txn reads[$]);
  int        row      [2][16];
  int        checked;
  int        candidates;
  tb_daddr_t where;
  tb_axi_txn match;
  tb_cmd_t   cmd;
  longint    cycle;

  foreach (row[r, k]) row[r][k] = -1;
  checked = 0;
  foreach (u_mon.log_cmds[i]) begin
    cmd   = u_mon.log_cmds[i].cmd;
    cycle = u_mon.log_cmds[i].cycle;
    if (cycle > sample + 2) break;
    if (cmd.kind == CmdAct) row[cmd.rank][4*cmd.bg+cmd.ba] = cmd.row;
    if (cmd.kind != CmdRd && cmd.kind != CmdRda) continue;
    if (cycle < sample + 2 - alert_window) continue;
    candidates = 0;
    foreach (reads[j]) begin
      where = map.decode(reads[j].addr[35:6]);
      if (where.rank != cmd.rank || where.bg != cmd.bg || where.ba != cmd.ba) continue;
      if (where.row != row[cmd.rank][4*cmd.bg+cmd.ba] || 8 * where.col != cmd.col) continue;
      if (reads[j].t_addr < 0 || reads[j].t_addr >= cycle) continue;
      if (reads[j].t_done >= 0 && reads[j].rcycle[0] < cycle) continue;
      candidates++;
      match = reads[j];
    end
    if (candidates != 1) continue;
    checked++;
    if (match.rcycle.size() > 0 && match.rcycle[0] <= sample)
      tb_log::error($sformatf(
                    "read of %s lost at the alert in cycle %0d returned data in cycle %0d",
                    map.text(match.addr[35:6]),
                    sample,
                    match.rcycle[0]
                    ));
  end
  return checked;
endfunction

// Distance in nCK from the nearest earlier RD to the corrupted command
function automatic int read_ahead(longint corrupted);
  int gap;
  gap = -1;
  foreach (u_mon.log_cmds[i]) begin
    if (u_mon.log_cmds[i].cmd.t >= corrupted) break;
    if (u_mon.log_cmds[i].cmd.kind == CmdRd || u_mon.log_cmds[i].cmd.kind == CmdRda)
      gap = int'(corrupted - u_mon.log_cmds[i].cmd.t);
  end
  return gap;
endfunction

task automatic test_alert_1600();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages     [$];
  bit           [29:0] lines     [$];
  tb_cmd_e             kinds     [4] = '{CmdRd, CmdRd, CmdAct, CmdWr};
  int                  rounds;
  int                  near;
  int                  gap;
  int                  checked;
  longint              sample;

  max_cycles            = 400_000;
  cfg                   = ddr4_1600();
  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.page_policy1 = 0;
  alert_start(cfg, settings);
  pick_pages(3, pages);
  pages.push_back(next_row_page(pages[0]));
  page_lines(pages, lines);
  fill_pages(pages);

  foreach (master[p]) master[p].set_pace(0, 100);
  rounds           = 6;
  near             = 0;
  checked          = 0;
  alert_traffic_on = 1'b1;
  fork
    alert_line_traffic(lines, 15, 12);
  join_none

  for (int i = 0; i < rounds; i++) begin
    wait_cycles(rng.range(300, 1200));
    u_phy.corrupt_parity_next(kinds[i%4], rng.below(4));
    wait_alert(i + 1, 20000, sample);
    if (sample < 0) break;
    gap = read_ahead(u_phy.model.corrupted_t[i]);
    if (gap >= 1 && gap <= 4) near++;
    $display("RESULT alert %0d on %s, nearest earlier RD %0d nCK ahead", i + 1,
             cmd_name(kinds[i%4]), gap);
    wait_alert_count(i + 1);
    checked += check_lost_reads(sample, alert_reads);
    check_alert_log(sample, 1, 2'b01);
  end

  alert_stop_traffic();
  check_lines(lines);
  check_alert_end(rounds, rounds);
  $display("RESULT %0d alerts with a RD 1 to 4 nCK ahead, %0d lost reads matched", near, checked);
  if (near == 0) tb_log::error("no alert had a RD 1 to 4 nCK ahead of the corrupted command");
  if (checked == 0) tb_log::error("no lost read was matched to its AXI read");
endtask

// =============================================================================
// alert_twice
// =============================================================================

task automatic test_alert_twice();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages     [$];
  bit           [29:0] lines     [$];
  longint              first;
  longint              second;
  longint              mrs_before;
  int                  lost;

  max_cycles            = 300_000;
  cfg                   = ddr4_3200();
  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.page_policy1 = 0;
  alert_start(cfg, settings);
  alert_pool(pages);
  page_lines(pages, lines);

  random_pace(30, 40);
  alert_traffic_on = 1'b1;
  fork
    alert_random_traffic(4'b1111, 8);
  join_none

  wait_cycles(rng.range(400, 1500));
  u_phy.corrupt_parity_next(rng.chance(50) ? CmdWr : CmdRd, rng.below(4));
  wait_alert(1, 20000, first);
  if (first >= 0) begin
    // The first replayed command fails, so the range of the second attempt
    // is the range of the first. Its last bundle reaches the DFI in S + 2.
    wait_cycles(4);
    lost = window_records(first);
    show_window(first);
    corrupt_after_mrs();
    wait_alert(2, 4000, second);
    mrs_before = u_mon.counts[CmdMrs];
    wait_alert_count(1);
    if (u_mon.counts[CmdMrs] == mrs_before)
      tb_log::error("recovery completed without a new MRS after the second alert");
    check_alert_log(second, 2, 2'b01, lost);
  end

  wait_cycles(1000);
  alert_stop_traffic();
  check_lines(lines);
  check_alert_end(1, 2);
endtask

// =============================================================================
// alert_fatal
// =============================================================================

task automatic test_alert_fatal();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages     [$];
  bit           [31:0] value;
  int                  retry;
  int                  waited;
  longint              sample;
  longint              commands;

  max_cycles            = 200_000;
  retry                 = 3;
  cfg                   = ddr4_3200();
  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.page_policy1 = 0;
  alert_start(cfg, settings, retry);
  alert_pool(pages);

  random_pace(30, 40);
  alert_traffic_on = 1'b1;
  fork
    alert_random_traffic(4'b1111, 8);
  join_none

  // Each recovery fails on its first replayed command
  wait_cycles(rng.range(400, 1500));
  u_phy.corrupt_parity_next(CmdWr, rng.below(4));
  wait_alert(1, 20000, sample);
  for (int attempt = 1; attempt <= retry && sample >= 0; attempt++) begin
    reg_read(RegStatus, value);
    if (value[3]) tb_log::error($sformatf("STATUS.fatal set after %0d failed recoveries",
                                          attempt - 1));
    corrupt_after_mrs();
    wait_alert(attempt + 1, 4000, sample);
  end

  waited = 0;
  value  = '0;
  while (!value[3] && waited < 2000) begin
    reg_read(RegStatus, value);
    wait_cycles(8);
    waited += 8;
  end
  if (!value[3]) tb_log::error("STATUS.fatal never set");
  reg_read(RegIntStatus, value);
  if (!value[3]) tb_log::error($sformatf("INT_STATUS %h without fatal", value));
  if (value[2]) tb_log::error($sformatf("INT_STATUS %h with alert, no recovery completed", value));
  reg_expect(RegAlertCnt, 32'h0, "ALERT_CNT after the fatal stop");
  reg_expect(RegAlertLog, 32'h0, "ALERT_LOG without a completed recovery");

  // Nothing more on the DFI
  alert_traffic_on = 1'b0;
  commands         = u_mon.command_total();
  wait_cycles(4000);
  if (u_mon.command_total() != commands)
    tb_log::error($sformatf(
                  "%0d DFI commands after the fatal stop", u_mon.command_total() - commands));
  reg_read(RegStatus, value);
  if (!value[3]) tb_log::error("STATUS.fatal fell before reset");
  if (u_phy.parity_error_count() != retry + 1)
    tb_log::error($sformatf(
                  "devices saw %0d parity errors, %0d were injected",
                  u_phy.parity_error_count(),
                  retry + 1
                  ));

  // The data returned before the stop was checked as it came
  foreach (master[p]) begin
    $display("RESULT port %0d: %0d reads and %0d writes left at the fatal stop", p,
             master[p].reads_open, master[p].writes_open);
    master[p].drop_all();
  end
endtask
