// =============================================================================
// tb_tests_policy.svh : page policies, rank runs and write watermarks
// =============================================================================

// =============================================================================
// Common steps
// =============================================================================

function automatic bit [29:0] line_at(int rank, int bg, int ba, int row, int col);
  bit [29:0] line;
  line = (30'(row) << (map.two_ranks ? 12 : 11)) | (30'(ba) << 9) | (30'(col) << 2) | 30'(bg);
  if (map.two_ranks) line |= 30'(rank) << 11;
  return line;
endfunction

// Places random content in the device and in the model, without DFI traffic
function automatic void preset_line(bit [29:0] line);
  bit        [511:0] data;
  tb_daddr_t         where;
  data  = rng.bits512();
  where = map.decode(line);
  u_phy.write_line(where.rank, where.bg, where.ba, where.row, 8 * where.col,
                   tb_line_t'(tb_ecc::encode_line(data, 1'b0)));
  model.preset(line, data);
endfunction

function automatic int bank_key(tb_cmd_t cmd);
  return 16 * cmd.rank + 4 * cmd.bg + cmd.ba;
endfunction

function automatic string bank_text(int key);
  return $sformatf("rank %0d bg %0d ba %0d", key / 16, (key / 4) % 4, key % 4);
endfunction

function automatic bit is_write_cas(tb_cmd_e kind);
  return kind == CmdWr || kind == CmdWra;
endfunction

function automatic bit is_read_cas(tb_cmd_e kind);
  return kind == CmdRd || kind == CmdRda;
endfunction

function automatic bit has_ap(tb_cmd_e kind);
  return kind == CmdRda || kind == CmdWra;
endfunction

// A PRE that is followed by a REF of its rank before any other command to its
// bank belongs to the refresh
function automatic bit refresh_pre(tb_cmd_t cmds[$], int index);
  for (int j = index + 1; j < cmds.size(); j++) begin
    if (cmds[j].kind == CmdRef && cmds[j].rank == cmds[index].rank) return 1'b1;
    if (cmds[j].kind != CmdRef && bank_key(cmds[j]) == bank_key(cmds[index])) return 1'b0;
  end
  return 1'b0;
endfunction

// Removes refreshes and the PREs made for them
function automatic void drop_refresh(ref tb_cmd_t cmds[$], output bit disturbed);
  tb_cmd_t kept[$];
  disturbed = 1'b0;
  foreach (cmds[i]) begin
    if (cmds[i].kind == CmdRef || cmds[i].kind == CmdPrea) disturbed = 1'b1;
    else if (!(cmds[i].kind == CmdPre && refresh_pre(cmds, i))) kept.push_back(cmds[i]);
  end
  cmds = kept;
endfunction

// Gaps and late AW would spread requests meant to be queued together
function automatic void tight_pace();
  foreach (master[p]) begin
    master[p].set_pace(0, 100);
    master[p].aw_late = 0;
  end
endfunction

task automatic policy_start(int policy, int timer = 64);
  tb_ctrl_t settings;
  settings              = ctrl_defaults();
  settings.page_policy0 = policy;
  settings.page_policy1 = policy;
  settings.page_timer   = timer;
  start(ddr4_3200(), settings);
  tight_pace();

  // Let the refreshes pulled in after init pass
  wait_quiet(300);
endtask

// Submits one line per port in the same cycle, waits until the DFI is quiet and
// returns the commands seen
task automatic run_together(bit write, bit [29:0] lines[$], output tb_cmd_t cmds[$],
                            output bit disturbed);
  tb_axi_txn txns[$];
  u_mon.clear();
  u_mon.log_on = 1'b1;
  foreach (lines[k]) begin
    txns.push_back(line_txn(write, lines[k], rng.bits512(), '1, 8'(k)));
    master[k].submit(txns[k]);
  end
  foreach (txns[k]) wait_txn(txns[k]);
  wait_quiet(100);
  u_mon.log_on = 1'b0;
  cmds.delete();
  foreach (u_mon.log_cmds[i]) cmds.push_back(u_mon.log_cmds[i].cmd);
  drop_refresh(cmds, disturbed);
endtask

function automatic string cmd_list(tb_cmd_t cmds[$]);
  string text;
  text = "";
  foreach (cmds[i]) text = {text, (i == 0) ? "" : " ", cmd_name(cmds[i].kind)};
  return text;
endfunction

// =============================================================================
// page_closed
// =============================================================================

// Checks the CAS kinds of one case, in DFI order
function automatic void expect_cas(string name, tb_cmd_t cmds[$], tb_cmd_e expected[$]);
  tb_cmd_e seen[$];
  bit      same;
  foreach (cmds[i]) if (is_cas(cmds[i].kind)) seen.push_back(cmds[i].kind);
  same = (seen.size() == expected.size());
  foreach (seen[i]) if (same && seen[i] != expected[i]) same = 1'b0;
  $display("RESULT %-28s %s", name, cmd_list(cmds));
  if (!same) begin
    string want;
    want = "";
    foreach (expected[i]) want = {want, " ", cmd_name(expected[i])};
    tb_log::error($sformatf("%s: commands %s, expected CAS sequence%s", name, cmd_list(cmds), want));
  end
endfunction

task automatic test_page_closed();
  /*verilator no_inline_task*/
  bit        disturbed;
  tb_cmd_t   cmds [$];
  bit [29:0] lines[$];

  policy_start(1);
  for (int ba = 0; ba < 4; ba++)
  for (int row = 1; row < 4; row++)
  for (int col = 0; col < 8; col++) preset_line(line_at(0, 0, ba, row, col));

  // Lone read
  lines = '{line_at(0, 0, 0, 1, 0)};
  run_together(1'b0, lines, cmds, disturbed);
  expect_cas("lone read", cmds, '{CmdRda});

  // Two reads to one row, queued together
  lines = '{line_at(0, 0, 1, 1, 0), line_at(0, 0, 1, 1, 5)};
  run_together(1'b0, lines, cmds, disturbed);
  expect_cas("two reads, one row", cmds, '{CmdRd, CmdRda});

  // Three reads to one row
  lines = '{line_at(0, 0, 2, 2, 1), line_at(0, 0, 2, 2, 2), line_at(0, 0, 2, 2, 3)};
  run_together(1'b0, lines, cmds, disturbed);
  expect_cas("three reads, one row", cmds, '{CmdRd, CmdRd, CmdRda});

  // Two reads to one bank, other rows
  lines = '{line_at(0, 0, 3, 1, 0), line_at(0, 0, 3, 2, 0)};
  run_together(1'b0, lines, cmds, disturbed);
  expect_cas("two reads, two rows", cmds, '{CmdRda, CmdRda});

  // The same cases with writes
  lines = '{line_at(0, 0, 0, 3, 4)};
  run_together(1'b1, lines, cmds, disturbed);
  expect_cas("lone write", cmds, '{CmdWra});

  lines = '{line_at(0, 0, 1, 3, 1), line_at(0, 0, 1, 3, 6)};
  run_together(1'b1, lines, cmds, disturbed);
  expect_cas("two writes, one row", cmds, '{CmdWr, CmdWra});

  lines = '{line_at(0, 0, 2, 3, 1), line_at(0, 0, 2, 3, 2), line_at(0, 0, 2, 3, 3)};
  run_together(1'b1, lines, cmds, disturbed);
  expect_cas("three writes, one row", cmds, '{CmdWr, CmdWr, CmdWra});

  lines = '{line_at(0, 0, 3, 2, 7), line_at(0, 0, 3, 3, 7)};
  run_together(1'b1, lines, cmds, disturbed);
  expect_cas("two writes, two rows", cmds, '{CmdWra, CmdWra});

  // Requests in other banks do not count
  lines = '{line_at(0, 0, 0, 2, 6), line_at(0, 0, 1, 2, 6)};
  run_together(1'b0, lines, cmds, disturbed);
  expect_cas("two reads, two banks", cmds, '{CmdRda, CmdRda});

  lines = '{line_at(0, 0, 0, 1, 7), line_at(0, 0, 1, 1, 7)};
  run_together(1'b1, lines, cmds, disturbed);
  expect_cas("two writes, two banks", cmds, '{CmdWra, CmdWra});
endtask

// =============================================================================
// page_open
// =============================================================================

// In a command list that starts with every bank closed: no auto-precharge,
// and a PRE is always followed by an ACT of another row in that bank
function automatic void check_open_stream(string name, tb_cmd_t cmds[$], bit exact,
                                          output int pres, output int reopens);
  int open_row[int];
  int closed_row[int];
  int key;
  pres    = 0;
  reopens = 0;
  foreach (cmds[i]) begin
    key = bank_key(cmds[i]);
    case (cmds[i].kind)
      CmdRda, CmdWra:
      tb_log::error($sformatf("%s: %s under the open policy", name, cmd_text(cmds[i])));
      CmdAct: begin
        if (closed_row.exists(key) && closed_row[key] == cmds[i].row) reopens++;
        if (exact && closed_row.exists(key) && closed_row[key] == cmds[i].row)
          tb_log::error($sformatf(
                        "%s: row %h of %s closed and opened again with no other row in between",
                        name,
                        cmds[i].row,
                        bank_text(key)
                        ));
        closed_row.delete(key);
        open_row[key] = cmds[i].row;
      end
      CmdPre: begin
        pres++;
        if (open_row.exists(key)) closed_row[key] = open_row[key];
        open_row.delete(key);
      end
      CmdPrea, CmdRef, CmdSre: begin
        tb_log::error($sformatf("%s: unexpected %s", name, cmd_text(cmds[i])));
        open_row.delete();
        closed_row.delete();
      end
      default: ;
    endcase
  end
  foreach (closed_row[k])
  tb_log::error($sformatf(
                "%s: %s precharged with no request for another row", name, bank_text(k)));
endfunction

task automatic test_page_open();
  /*verilator no_inline_task*/
  tb_cmd_t   cmds    [$];
  tb_cmd_t   all     [$];
  bit [29:0] lines   [$];
  bit [29:0] reads   [$];
  bit [29:0] writes  [$];
  tb_axi_txn txn;
  bit        disturbed;
  bit        idle_refresh;
  int        pres;
  int        reopens;
  int        issued;
  int        port;

  policy_start(0);
  for (int ba = 0; ba < 4; ba++)
  for (int row = 1; row < 5; row++)
  for (int col = 0; col < 8; col++) preset_line(line_at(0, 0, ba, row, col));

  // A lone read leaves its row open through a long idle time
  lines = '{line_at(0, 0, 0, 1, 0)};
  run_together(1'b0, lines, cmds, disturbed);
  all = cmds;
  expect_cas("lone read", cmds, '{CmdRd});
  u_mon.clear();
  u_mon.log_on = 1'b1;
  wait_cycles(2000);
  u_mon.log_on = 1'b0;
  cmds.delete();
  foreach (u_mon.log_cmds[i]) cmds.push_back(u_mon.log_cmds[i].cmd);
  drop_refresh(cmds, disturbed);
  if (cmds.size() != 0)
    tb_log::error($sformatf("idle controller issued %s", cmd_list(cmds)));
  idle_refresh = disturbed;

  // Same row: no ACT, no PRE, unless a refresh closed the bank meanwhile
  lines = '{line_at(0, 0, 0, 1, 3)};
  run_together(1'b0, lines, cmds, disturbed);
  all = {all, cmds};
  if (idle_refresh && cmds.size() != 0 && cmds[0].kind == CmdAct) cmds.pop_front();
  if (!disturbed && (cmds.size() != 1 || cmds[0].kind != CmdRd))
    tb_log::error($sformatf("row hit: commands %s, expected RD", cmd_list(cmds)));
  $display("RESULT %-28s %s", "row hit", cmd_list(cmds));

  // Other row: PRE, ACT, RD
  lines = '{line_at(0, 0, 0, 2, 3)};
  run_together(1'b0, lines, cmds, disturbed);
  all = {all, cmds};
  if (!disturbed && (cmds.size() != 3 || cmds[0].kind != CmdPre || cmds[1].kind != CmdAct ||
                     cmds[2].kind != CmdRd))
    tb_log::error($sformatf("row conflict: commands %s, expected PRE ACT RD", cmd_list(cmds)));
  $display("RESULT %-28s %s", "row conflict", cmd_list(cmds));

  // Writes keep their rows open as well
  lines = '{line_at(0, 0, 1, 1, 0), line_at(0, 0, 1, 1, 1)};
  run_together(1'b1, lines, cmds, disturbed);
  all = {all, cmds};
  expect_cas("two writes, one row", cmds, '{CmdWr, CmdWr});
  check_open_stream("directed", all, 1'b1, pres, reopens);

  // Reads and writes on four rows of four banks, on separate columns so that
  // no read is answered from the write queue
  for (int ba = 0; ba < 4; ba++)
  for (int row = 1; row < 5; row++) begin
    for (int col = 0; col < 8; col++) reads.push_back(line_at(0, 0, ba, row, col));
    for (int col = 8; col < 16; col++) writes.push_back(line_at(0, 0, ba, row, col));
  end
  wait_quiet(100);
  u_mon.clear();
  u_mon.log_on = 1'b1;
  issued = 0;
  while (issued < 1200) begin
    port = rng.below(NumPorts);
    if (master[port].outstanding() < 6) begin
      if (rng.chance(40)) txn = line_txn(1'b1, writes[rng.below(writes.size())], rng.bits512());
      else txn = line_txn(1'b0, reads[rng.below(reads.size())]);
      txn.id = 8'(port);
      master[port].submit(txn);
      issued++;
    end
    if (rng.chance(30)) @(posedge clk);
  end
  wait_idle();
  wait_quiet(100);
  u_mon.log_on = 1'b0;
  cmds.delete();
  foreach (u_mon.log_cmds[i]) cmds.push_back(u_mon.log_cmds[i].cmd);
  drop_refresh(cmds, disturbed);

  // The directed part left some rows open. A request for the old row can
  // arrive between a PRE and the ACT it was made for, so a reopened row is
  // an error only when it is common.
  cmds = {all, cmds};
  check_open_stream("random", cmds, 1'b0, pres, reopens);
  $display("MEASURE open policy, random traffic: %0d CAS, %0d ACT, %0d PRE, %0d rows reopened",
           u_mon.counts[CmdRd] + u_mon.counts[CmdWr], u_mon.counts[CmdAct], pres, reopens);
  if (reopens * 4 > pres)
    tb_log::error($sformatf("%0d of %0d PRE closed a row that was opened again next", reopens,
                            pres));
endtask

// =============================================================================
// page_timer
// =============================================================================

// Runs the lines, then follows every bank touched until it is precharged
task automatic timer_case(string name, bit write, bit [29:0] lines[$], int spacing[$], int timer,
                          ref int checked);
  tb_axi_txn      txns     [$];
  tb_cmd_t        all      [$];
  tb_cmd_t        cmd;
  longint         cycle;
  longint         last_cas [int];
  longint         closed_at[int];
  int             key;
  longint         delay;

  u_mon.clear();
  u_mon.log_on = 1'b1;
  foreach (lines[k]) begin
    if (k > 0) wait_cycles(spacing[k]);
    txns.push_back(line_txn(write, lines[k], rng.bits512(), '1, 8'(k)));
    master[k%NumPorts].submit(txns[k]);
  end
  foreach (txns[k]) wait_txn(txns[k]);
  wait_quiet(timer + 100);
  u_mon.log_on = 1'b0;

  foreach (u_mon.log_cmds[i]) all.push_back(u_mon.log_cmds[i].cmd);
  foreach (u_mon.log_cmds[i]) begin
    cmd   = u_mon.log_cmds[i].cmd;
    cycle = u_mon.log_cmds[i].cycle;
    key   = bank_key(cmd);
    if (cmd.kind == CmdRef) begin
      $display("RESULT %-28s refresh of rank %0d", name, cmd.rank);
    end else if (cmd.kind == CmdPrea) begin
      for (int k = 16 * cmd.rank; k < 16 * cmd.rank + 16; k++) last_cas.delete(k);
    end else if (cmd.kind == CmdPre && refresh_pre(all, i)) begin
      last_cas.delete(key);
    end else if (is_cas(cmd.kind)) begin
      if (has_ap(cmd.kind))
        tb_log::error($sformatf("%s: %s under the timer policy", name, cmd_text(cmd)));
      last_cas[key] = cycle;
      closed_at.delete(key);
    end else if (cmd.kind == CmdPre && last_cas.exists(key)) begin
      delay = cycle - last_cas[key];
      $display("RESULT %-28s %s precharged %0d cycles after its last CAS (timer %0d)", name,
               bank_text(key), delay, timer);
      if (delay < timer || delay > timer + 16)
        tb_log::error($sformatf(
                      "%s: %s precharged %0d cycles after its last CAS, expected %0d to %0d",
                      name,
                      bank_text(key),
                      delay,
                      timer,
                      timer + 16
                      ));
      closed_at[key] = cycle;
      checked++;
    end else if (cmd.kind != CmdAct) begin
      tb_log::error($sformatf("%s: unexpected %s", name, cmd_text(cmd)));
    end
  end
  foreach (last_cas[k])
  if (!closed_at.exists(k))
    tb_log::error($sformatf("%s: %s still open %0d cycles after its last CAS", name, bank_text(k),
                            timer + 100));
endtask

task automatic test_page_timer();
  /*verilator no_inline_task*/
  int        checked;
  int        timer;
  bit [29:0] lines  [$];
  int        spacing[$];

  if (!$value$plusargs("TIMER=%d", timer)) timer = 100;
  policy_start(2, timer);
  checked = 0;
  for (int ba = 0; ba < 4; ba++)
  for (int col = 0; col < 8; col++) preset_line(line_at(0, 1, ba, 1, col));

  // One bank, one read
  timer_case("lone read", 1'b0, '{line_at(0, 1, 0, 1, 0)}, '{0}, timer, checked);

  // A second hit restarts the time
  timer_case("hit after half the time", 1'b0, '{line_at(0, 1, 0, 1, 1), line_at(0, 1, 0, 1, 2)},
             '{0, timer / 2}, timer, checked);

  // Two banks, each on its own time
  timer_case("two banks", 1'b0, '{line_at(0, 1, 1, 1, 0), line_at(0, 1, 2, 1, 0)}, '{0, 30},
             timer, checked);

  // Writes
  timer_case("lone write", 1'b1, '{line_at(0, 1, 3, 1, 4)}, '{0}, timer, checked);
  timer_case("two writes, two banks", 1'b1, '{line_at(0, 1, 1, 1, 5), line_at(0, 1, 2, 1, 5)},
             '{0, timer / 4}, timer, checked);

  // A shorter time set at run time
  timer = timer / 2;
  reg_write(RegPage, {16'(timer), 12'h0, 2'd2, 2'd2});
  timer_case("shorter timer", 1'b0, '{line_at(0, 1, 3, 1, 0), line_at(0, 1, 0, 1, 3)}, '{0, 10},
             timer, checked);
endtask

// =============================================================================
// rank_run
// =============================================================================

// Two sequential read streams, one per rank, offered alternately
task automatic test_rank_run();
  /*verilator no_inline_task*/
  tb_dram_cfg_t         cfg;
  tb_ctrl_t             settings;
  bit            [29:0] base      [2];
  int                   issued    [2];
  int                   lines;
  int                   cas;
  int                   switches;
  int                   last_rank;
  int                   allowed;
  longint               acts;
  longint               refreshes;
  real                  occupancy;

  cfg                   = ddr4_3200();
  cfg.two_ranks         = 1;
  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.page_policy1 = 0;
  start(cfg, settings);
  tight_pace();

  // Each stream stays in one rank and one row of each bank
  lines = 2048;
  for (int s = 0; s < 2; s++) begin
    base[s] = line_at(s, 0, 0, 16'h0123 + s, 0);
    for (int k = 0; k < lines; k++) preset_line(base[s] + 30'(k));
  end

  u_mon.clear();
  u_mon.log_on = 1'b1;
  issued[0] = 0;
  issued[1] = 0;
  while (issued[0] < lines || issued[1] < lines) begin
    for (int s = 0; s < 2; s++) begin
      if (issued[s] < lines && master[s].outstanding() < 24) begin
        master[s].submit(line_txn(1'b0, base[s] + 30'(issued[s]), '0, '1, 8'(s)));
        issued[s]++;
      end
    end
    @(posedge clk);
  end
  wait_idle();
  u_mon.log_on = 1'b0;

  cas       = 0;
  switches  = 0;
  last_rank = -1;
  foreach (u_mon.log_cmds[i]) begin
    if (!is_cas(u_mon.log_cmds[i].cmd.kind)) continue;
    cas++;
    if (last_rank >= 0 && u_mon.log_cmds[i].cmd.rank != last_rank) switches++;
    last_rank = u_mon.log_cmds[i].cmd.rank;
  end

  // A rank with nothing ready is charged with its ACTs and refreshes
  acts      = u_mon.counts[CmdAct];
  refreshes = u_mon.counts[CmdRef];
  allowed   = (cas + settings.rank_run - 1) / settings.rank_run + int'(acts + refreshes) + 4;
  occupancy = u_mon.occupancy();
  $display("MEASURE two-rank sequential reads: occupancy %0.1f%%, %0d CAS, %0d rank switches",
           occupancy, cas, switches);
  $display("MEASURE switch limit %0d (rank_run %0d, %0d ACT, %0d REF)", allowed,
           settings.rank_run, acts, refreshes);
  if (cas != 2 * lines) tb_log::error($sformatf("%0d CAS for %0d lines", cas, 2 * lines));
  if (occupancy < 90.0)
    tb_log::error($sformatf("two-rank sequential occupancy %0.1f%% below 90%%", occupancy));
  if (switches > allowed)
    tb_log::error($sformatf("%0d rank switches over %0d CAS, at most %0d expected", switches, cas,
                            allowed));
endtask

// =============================================================================
// watermarks
// =============================================================================

typedef struct {
  longint first;
  longint last;
  int     length;
  int     before_hi;
  int     after_lo;
  int     after_hi;
} policy_drain_t;

// Number of writes known to be in the write queue at a cycle, from below
// (B seen) and from above (AW and last W seen), before the CAS counted
function automatic void queued_writes(tb_axi_txn writes[$], longint cycle, int issued,
                                      output int low, output int high);
  longint entered;
  low  = -issued;
  high = -issued;
  foreach (writes[k]) begin
    entered = (writes[k].t_wlast > writes[k].t_addr) ? writes[k].t_wlast : writes[k].t_addr;
    if (writes[k].t_done >= 0 && writes[k].t_done <= cycle) low++;
    if (writes[k].t_addr >= 0 && writes[k].t_wlast >= 0 && entered <= cycle) high++;
  end
endfunction

// One phase: reads keep the read queue full while writes trickle in
task automatic watermark_phase(int hi, int lo, int dmin, int dmax, bit [29:0] reads[$],
                               bit [29:0] writes[$], ref int next_write);
  tb_axi_txn       written[$];
  tb_axi_txn       txn;
  policy_drain_t   drains [$];
  policy_drain_t   drain;
  bit              draining;
  tb_cmd_t         cmd;
  longint          cycle;
  longint          stop;
  longint          pick;
  longint          refreshes[$];
  int              excused;
  int              issued;
  int              low;
  int              high;
  int              cycles;
  string           lengths;

  reg_write(RegSched, {1'b0, 7'(dmax), 1'b0, 7'(dmin), 1'b0, 7'(lo), 1'b0, 7'(hi)});
  wait_quiet(100);
  u_mon.clear();
  u_mon.log_on = 1'b1;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 8000;

  for (int cycle = 0; cycle < cycles; cycle++) begin
    for (int p = 0; p < 3; p++) begin
      if (master[p].outstanding() < 24) begin
        txn = line_txn(1'b0, reads[rng.below(reads.size())], '0, '1, 8'(p));
        master[p].submit(txn);
      end
    end
    if (cycle >= 300 && cycle % 37 == 0) begin
      txn = line_txn(1'b1, writes[next_write], rng.bits512(), '1, 8'(3));
      next_write = (next_write + 1) % writes.size();
      master[3].submit(txn);
      written.push_back(txn);
    end
    @(posedge clk);
  end

  // Reads end first, so the writes left below the watermark drain after stop
  stop = longint'(tb_log::cycle);
  wait_idle();
  wait_quiet(100);
  u_mon.log_on = 1'b0;

  // Group the write CAS into drains, split by read CAS
  issued   = 0;
  draining = 1'b0;
  foreach (u_mon.log_cmds[i]) begin
    cmd   = u_mon.log_cmds[i].cmd;
    cycle = u_mon.log_cmds[i].cycle;
    if (cycle > stop) break;
    if (is_read_cas(cmd.kind)) begin
      if (draining) begin
        queued_writes(written, drain.last - 2, issued, low, high);
        drain.after_lo = low;
        drain.after_hi = high;
        drains.push_back(drain);
      end
      draining = 1'b0;
    end else if (is_write_cas(cmd.kind)) begin
      // The CAS was picked two cycles before it is on the DFI
      pick = cycle - 2;
      if (!draining) begin
        draining     = 1'b1;
        drain.first  = cycle;
        drain.length = 0;
        queued_writes(written, pick, issued, low, high);
        drain.before_hi = high;
      end
      drain.last = cycle;
      drain.length++;
      issued++;
    end
  end

  // A rank held for refresh has no eligible read, which starts a drain early
  foreach (u_mon.log_cmds[i])
  if (u_mon.log_cmds[i].cmd.kind == CmdRef) refreshes.push_back(u_mon.log_cmds[i].cycle);

  lengths = "";
  excused = 0;
  foreach (drains[d]) begin
    bit near_refresh;
    near_refresh = 1'b0;
    foreach (refreshes[r])
    if (drains[d].first > refreshes[r] - 64 && drains[d].first < refreshes[r] + 64)
      near_refresh = 1'b1;
    lengths = {lengths, $sformatf(" %0d", drains[d].length)};
    if (near_refresh && drains[d].before_hi < hi) excused++;
    else if (drains[d].before_hi < hi)
      tb_log::error($sformatf(
                    "drain at cycle %0d started with at most %0d writes queued, high watermark %0d",
                    drains[d].first,
                    drains[d].before_hi,
                    hi
                    ));
    if (drains[d].length > dmax)
      tb_log::error($sformatf(
                    "drain at cycle %0d issued %0d writes, drain_max %0d",
                    drains[d].first,
                    drains[d].length,
                    dmax
                    ));
    if (drains[d].length < dmax && drains[d].after_lo > lo + 1)
      tb_log::error($sformatf(
                    "drain at cycle %0d stopped after %0d writes with at least %0d queued, low watermark %0d",
                    drains[d].first,
                    drains[d].length,
                    drains[d].after_lo,
                    lo
                    ));
    if (drains[d].length < dmax && drains[d].after_hi < lo - 1)
      tb_log::error($sformatf(
                    "drain at cycle %0d went below the low watermark %0d, at most %0d left",
                    drains[d].first,
                    lo,
                    drains[d].after_hi
                    ));
  end
  $display("MEASURE watermarks hi %0d lo %0d drain_max %0d: %0d writes, drains of%s", hi, lo,
           dmax, written.size(), lengths);
  if (excused != 0)
    $display("RESULT %0d drains started below the high watermark next to a refresh", excused);
  if (drains.size() < 2)
    tb_log::error($sformatf("only %0d drains seen with hi %0d lo %0d", drains.size(), hi, lo));
endtask

task automatic test_watermarks();
  /*verilator no_inline_task*/
  tb_ctrl_t        settings;
  bit       [29:0] reads     [$];
  bit       [29:0] writes    [$];
  int              next_write;

  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.age_write    = 16'hFFFF;
  start(ddr4_3200(), settings);
  tight_pace();

  // Reads on banks 0 and 1 of every bank group, writes on banks 2 and 3
  for (int ba = 0; ba < 2; ba++)
  for (int bg = 0; bg < 4; bg++)
  for (int col = 0; col < 16; col++) begin
    reads.push_back(line_at(0, bg, ba, 7, col));
    preset_line(reads[$]);
  end
  for (int row = 8; row < 16; row++)
  for (int col = 0; col < 16; col++)
  for (int bg = 0; bg < 4; bg++)
  for (int ba = 2; ba < 4; ba++) writes.push_back(line_at(0, bg, ba, row, col));
  next_write = 0;

  watermark_phase(24, 8, 4, 64, reads, writes, next_write);
  watermark_phase(40, 4, 4, 12, reads, writes, next_write);
endtask
