// =============================================================================
// tb_tests_urgent_check.svh : urgent reads preempting a write drain
// =============================================================================

// =============================================================================
// Preemption checker
// =============================================================================

// Writes of the preemption tests, looked up by their DFI key
tb_axi_txn preempt_writes[longint][$];

// Urgent reads under watch, with what the checker finds on the DFI
typedef struct {
  tb_axi_txn read;
  tb_daddr_t where;
  longint    pick;
  int        rd_index;
  longint    rd_bundle;
  int        act_index;
  int        pre_index;
  int        maint_index;
  bit        inside_refresh;
  bit        maintenance;
} preempt_read_t;

int        preempt_count [string];
int        preempt_shown [string];
longint    preempt_earliest [$];
tb_axi_txn preempt_wr_txn   [int];

function automatic void preempt_note(string what, int count = 1);
  if (preempt_count.exists(what)) preempt_count[what] += count;
  else preempt_count[what] = count;
endfunction

function automatic longint dfi_bundle(int index);
  return u_mon.log_cmds[index].cycle - 2;
endfunction

// Bundle whose command on the given phase meets nck, rounded up
function automatic longint bundle_at(longint nck, int phase);
  longint offset;
  offset = nck - phase;
  if (offset <= 0) return -2 - ((-offset) / 4);
  return (offset + 3) / 4 - 2;
endfunction

// Write-to-read distance in controller cycles, bundle to bundle
function automatic int preempt_distance(tb_cmd_t write, tb_cmd_t read);
  int wtr;
  if (write.rank != read.rank)
    return (dram_cfg.wtr_rank + dram_cfg.wr_phase - dram_cfg.rd_phase + 3) / 4;
  wtr = (write.bg == read.bg) ? dram_cfg.wtr_l : dram_cfg.wtr_s;
  return (dram_cfg.al + dram_cfg.cwl + dram_cfg.pl + 4 + wtr + dram_cfg.wr_phase -
          dram_cfg.rd_phase + 3) / 4;
endfunction

function automatic longint write_key(bit [29:0] line);
  tb_daddr_t where;
  where = map.decode(line);
  return cas_key(where.rank, where.bg, where.ba, where.row, 8 * where.col);
endfunction

// A write counts as aged once it may have waited AGE.write cycles, counted
// from its AW or last W, whichever is later. That start is the earliest its
// line can have entered the write queue, so the age is never underestimated.
function automatic bit write_aged(int index);
  tb_axi_txn txn;
  longint    entry;
  if (!preempt_wr_txn.exists(index)) return 1'b0;
  txn   = preempt_wr_txn[index];
  entry = (txn.t_wlast > txn.t_addr) ? txn.t_wlast : txn.t_addr;
  return dfi_bundle(index) - entry >= longint'(ctrl.age_write);
endfunction

// One pass over the DFI log: the earliest bundle of every command under the
// device rules of the commands before it, and the write behind every WR
function automatic void preempt_scan();
  tb_dram_timing timing;
  tb_cmd_t       cmd;
  int            open_row[2][16];
  longint        key;
  timing = new(dram_cfg);
  preempt_earliest.delete();
  preempt_wr_txn.delete();
  foreach (u_mon.log_cmds[i]) begin
    cmd = u_mon.log_cmds[i].cmd;
    preempt_earliest.push_back(bundle_at(timing.earliest(cmd), u_mon.log_cmds[i].phase));
    timing.apply(cmd);
    if (cmd.kind == CmdAct) open_row[cmd.rank&1][4*cmd.bg+cmd.ba] = cmd.row;
    if (!is_write(cmd.kind)) continue;
    key = cas_key(cmd.rank, cmd.bg, cmd.ba, open_row[cmd.rank&1][4*cmd.bg+cmd.ba], cmd.col);
    if (!preempt_writes.exists(key)) continue;
    foreach (preempt_writes[key][k]) begin
      if (preempt_writes[key][k].t_addr >= 0 && preempt_writes[key][k].t_addr < u_mon.log_cmds[i].cycle) begin
        preempt_wr_txn[i] = preempt_writes[key][k];
        preempt_writes[key].delete(k);
        break;
      end
    end
  end
endfunction

// Earliest bundle of a RD with the write CAS of its rank in the open bundle
// range (skip_from, skip_to) left out. The replay starts 400 cycles back, which
// holds every rule a RD depends on.
function automatic longint read_earliest_without(int rd_index, longint skip_from, longint skip_to);
  tb_dram_timing timing;
  tb_cmd_t       cmd;
  int            first;
  longint        at;
  timing = new(dram_cfg);
  at     = u_mon.log_cmds[rd_index].cycle;
  first  = rd_index;
  while (first > 0 && u_mon.log_cmds[first-1].cycle >= at - 400) first--;
  for (int i = first; i < rd_index; i++) begin
    cmd = u_mon.log_cmds[i].cmd;
    if (is_write(cmd.kind) && cmd.rank == u_mon.log_cmds[rd_index].cmd.rank &&
        dfi_bundle(i) > skip_from && dfi_bundle(i) < skip_to)
      continue;
    timing.apply(cmd);
  end
  return bundle_at(timing.earliest(u_mon.log_cmds[rd_index].cmd), u_mon.log_cmds[rd_index].phase);
endfunction

// A bundle in [from, to) whose phase of the command was free, -1 if none
function automatic longint free_bundle(int index, longint from, longint to);
  int phase;
  bit taken;
  phase = u_mon.log_cmds[index].phase;
  for (longint b = from; b < to; b++) begin
    taken = 1'b0;
    for (int i = index; i >= 0 && dfi_bundle(i) >= b; i--)
      if (dfi_bundle(i) == b && u_mon.log_cmds[i].phase == phase) taken = 1'b1;
    if (!taken) return b;
  end
  return -1;
endfunction

function automatic void preempt_window(preempt_read_t watch);
  longint from;
  from = watch.pick - 4;
  $display("       %s", watch.read.text());
  $display("       %s, first pick %0d, RD bundle %0d", map.text(watch.read.addr[35:6]), watch.pick,
           watch.rd_bundle);
  foreach (u_mon.log_cmds[i]) begin
    if (dfi_bundle(i) < from) continue;
    if (i > watch.rd_index) break;
    $display("       bundle %0d (P %s%0d): %s%s", dfi_bundle(i), dfi_bundle(i) >= watch.pick ? "+" : "",
             dfi_bundle(i) - watch.pick, cmd_text(u_mon.log_cmds[i].cmd),
             (is_write(u_mon.log_cmds[i].cmd.kind) && write_aged(i)) ? " (aged)" : "");
  end
endfunction

function automatic void preempt_fail(string what, preempt_read_t watch, string detail);
  preempt_note(what);
  if (!preempt_shown.exists(what)) preempt_shown[what] = 0;
  preempt_shown[what]++;
  if (preempt_shown[what] > 3) return;
  tb_log::error($sformatf("%s: %s", what, detail));
  preempt_window(watch);
endfunction

function automatic bit same_bank(tb_cmd_t cmd, tb_daddr_t where);
  return cmd.rank == where.rank && cmd.bg == where.bg && cmd.ba == where.ba;
endfunction

// The row of a CAS was open from the bundle on, so the CAS needed no ACT
function automatic bit row_open_since(int index, longint from);
  tb_cmd_t cas;
  tb_cmd_t cmd;
  cas = u_mon.log_cmds[index].cmd;
  for (int i = index - 1; i >= 0 && dfi_bundle(i) >= from; i--) begin
    cmd = u_mon.log_cmds[i].cmd;
    if (cmd.rank != cas.rank) continue;
    if (cmd.kind == CmdPrea || cmd.kind == CmdRef) return 1'b0;
    if (cmd.bg == cas.bg && cmd.ba == cas.ba && cmd.kind inside {CmdAct, CmdPre, CmdRda, CmdWra})
      return 1'b0;
  end
  return 1'b1;
endfunction

// The urgent read whose row an ACT opens, if one is waiting for it
function automatic bit urgent_act(ref preempt_read_t watches[$], int index);
  tb_cmd_t cmd;
  cmd = u_mon.log_cmds[index].cmd;
  foreach (watches[k]) begin
    if (watches[k].rd_index < 0 || !same_bank(cmd, watches[k].where)) continue;
    if (cmd.row != watches[k].where.row) continue;
    if (u_mon.log_cmds[index].cycle >= watches[k].read.t_addr &&
        index < watches[k].rd_index)
      return 1'b1;
  end
  return 1'b0;
endfunction

// Another urgent read was outstanding at some time from the first pick of
// this one to its RD
function automatic bit urgent_overlap(ref preempt_read_t watches[$], int self);
  foreach (watches[k]) begin
    if (k == self) continue;
    if (watches[k].read.t_addr <= watches[self].rd_bundle + 2 &&
        (watches[k].rd_index < 0 ? watches[k].read.t_done : watches[k].rd_bundle) >= watches[self].pick)
      return 1'b1;
  end
  return 1'b0;
endfunction

// Another urgent read of the rank and bank group waits at the bundle
function automatic bit group_mate(ref preempt_read_t watches[$], int self, longint bundle);
  foreach (watches[k]) begin
    if (k == self || watches[k].rd_index < 0) continue;
    if (watches[k].where.rank != watches[self].where.rank || watches[k].where.bg != watches[self].where.bg)
      continue;
    if (watches[k].pick < bundle && bundle < watches[k].rd_bundle) return 1'b1;
  end
  return 1'b0;
endfunction

// Finds the RD, ACT and PRE of every urgent read on the DFI
function automatic void preempt_locate(tb_axi_txn reads[$], ref preempt_read_t watches[$]);
  preempt_read_t watch;
  int            open_row[2][16];
  longint        rd_at   [longint][$];
  longint        key;
  tb_cmd_t       cmd;
  longint        ref_at  [$];
  bit            closed;
  longint        first_own;

  foreach (u_mon.log_cmds[i]) begin
    cmd = u_mon.log_cmds[i].cmd;
    if (cmd.kind == CmdAct) open_row[cmd.rank&1][4*cmd.bg+cmd.ba] = cmd.row;
    if (cmd.kind == CmdRef) ref_at.push_back(u_mon.log_cmds[i].cycle);
    if (!is_read(cmd.kind)) continue;
    rd_at[cas_key(cmd.rank, cmd.bg, cmd.ba, open_row[cmd.rank&1][4*cmd.bg+cmd.ba], cmd.col)].push_back(i);
  end

  watches.delete();
  foreach (reads[i]) begin
    if (!reads[i].done || reads[i].decerr || reads[i].lines() != 1) continue;
    watch.read           = reads[i];
    watch.where          = map.decode(reads[i].addr[35:6]);
    watch.pick           = reads[i].t_entry + 1;
    watch.rd_index       = -1;
    watch.act_index      = -1;
    watch.pre_index      = -1;
    watch.maint_index    = -1;
    watch.inside_refresh = 1'b0;
    watch.maintenance    = 1'b0;
    key = cas_key(watch.where.rank, watch.where.bg, watch.where.ba, watch.where.row, 8 * watch.where.col);
    if (rd_at.exists(key)) begin
      foreach (rd_at[key][k]) begin
        if (u_mon.log_cmds[rd_at[key][k]].cycle >= reads[i].t_addr + 2) begin
          watch.rd_index = int'(rd_at[key][k]);
          break;
        end
      end
    end
    if (watch.rd_index >= 0) begin
      watch.rd_bundle = dfi_bundle(watch.rd_index);
      // A rank is held for a while before its REF, so a REF up to 64 cycles
      // after the RD counts as well
      foreach (ref_at[k])
        if (ref_at[k] <= u_mon.log_cmds[watch.rd_index].cycle + 64 &&
            ref_at[k] + model.rfc_cycles >= reads[i].t_addr)
          watch.inside_refresh = 1'b1;

      // Row commands of the read, walking back from its RD
      closed = 1'b0;
      for (int j = watch.rd_index - 1; j >= 0 && dfi_bundle(j) >= watch.pick - 1; j--) begin
        cmd = u_mon.log_cmds[j].cmd;
        if (cmd.rank == watch.where.rank && !is_cas(cmd.kind) && !(cmd.kind inside {CmdAct, CmdPre})) begin
          watch.maintenance = 1'b1;
          if (watch.maint_index < 0) watch.maint_index = j;
        end
        if (closed || (!same_bank(cmd, watch.where) && cmd.kind != CmdPrea)) continue;
        if (cmd.kind == CmdAct && watch.act_index < 0 && cmd.row == watch.where.row) begin
          watch.act_index = j;
        end else if (watch.act_index >= 0 &&
                     (cmd.kind inside {CmdPre, CmdWra, CmdRda} ||
                      (cmd.kind == CmdPrea && cmd.rank == watch.where.rank))) begin
          if (dfi_bundle(j) >= watch.pick) watch.pre_index = j;
          closed = 1'b1;
        end
      end
      if (watch.act_index >= 0 && dfi_bundle(watch.act_index) < watch.pick) begin
        watch.act_index = -1;
        watch.pre_index = -1;
      end

      // The first pick is at the latest 3 cycles after entry, and never
      // after the first command of the read
      first_own = watch.rd_bundle;
      if (watch.act_index >= 0) first_own = dfi_bundle(watch.act_index);
      if (watch.pre_index >= 0) first_own = dfi_bundle(watch.pre_index);
      watch.pick = reads[i].t_entry + 3;
      if (first_own < watch.pick) watch.pick = first_own;
    end
    watches.push_back(watch);
  end
endfunction

// Checks every urgent read of the list against the preemption rule. The
// first pick P of a read is not visible on the DFI. It is taken as the
// latest bundle that fits both the rule, about 3 cycles after the AR
// handshake, and the read's own commands, so P is its entry + 3 unless its
// PRE, ACT or RD came earlier. A later P can only widen the tolerance of a
// write in the bundle of P.
task automatic check_preempt(tb_axi_txn reads[$], string label);
  preempt_read_t watches[$];
  preempt_read_t watch;
  tb_cmd_t       cmd;
  tb_cmd_t       read_cmd;
  longint        bundle;
  longint        earliest;
  longint        free_at;
  longint        wait_end;
  longint        most_pushed;
  longint        row_lag[2];
  int            distance;
  int            writes_in_wait;
  int            pending;
  string         names[$];

  preempt_count.delete();
  preempt_shown.delete();
  preempt_scan();
  preempt_locate(reads, watches);
  most_pushed = 0;
  row_lag     = '{0, 0};

  foreach (watches[u]) begin
    watch = watches[u];
    if (watch.rd_index < 0) begin
      preempt_note("urgent reads without a RD (forwarded)");
      continue;
    end
    preempt_note("urgent reads checked");
    if (watch.inside_refresh) preempt_note("urgent reads inside a refresh");
    if (watch.act_index < 0) preempt_note("urgent reads that were row hits at their first pick");
    else if (watch.pre_index < 0) preempt_note("urgent reads to a closed bank");
    else preempt_note("urgent reads to a bank with another row open");
    read_cmd = u_mon.log_cmds[watch.rd_index].cmd;

    // No write picked after the first pick sets the RD. A write in the
    // bundle of P stays in the replay, so it is neither failed nor counted.
    earliest = read_earliest_without(watch.rd_index, watch.pick, watch.rd_bundle);
    if (watch.act_index < 0 && earliest < watch.pick) earliest = watch.pick;
    if (watch.rd_bundle - earliest > most_pushed) most_pushed = watch.rd_bundle - earliest;
    for (int j = watch.rd_index - 1; j >= 0 && dfi_bundle(j) >= watch.pick; j--) begin
      cmd = u_mon.log_cmds[j].cmd;
      if (!is_write(cmd.kind) || cmd.rank != watch.where.rank) continue;
      bundle = dfi_bundle(j);
      if (bundle > watch.pick && write_aged(j)) preempt_note("aged writes picked while an urgent read waited");
      if (same_bank(cmd, watch.where) && bundle > watch.pick) begin
        if (write_aged(j)) preempt_note("aged writes to the bank of a waiting urgent read");
        else
          preempt_fail("normal write to the bank of a queued urgent read", watch, $sformatf(
                       "%s in bundle %0d, P + %0d", cmd_text(cmd), bundle, bundle - watch.pick));
      end
      distance = preempt_distance(cmd, read_cmd);
      if (bundle + distance != watch.rd_bundle || watch.rd_bundle <= earliest) continue;
      if (free_bundle(watch.rd_index, earliest, watch.rd_bundle) < 0) continue;
      if (write_aged(j)) begin
        preempt_note("aged writes that set the RD of an urgent read");
      end else if (group_mate(watches, u, bundle)) begin
        preempt_note("tolerated: write sets the RD of the second urgent read of a bank group");
      end else begin
        preempt_fail("write picked after the first pick sets the urgent RD", watch, $sformatf(
                     "%s in bundle %0d (P + %0d), D %0d, RD in bundle %0d, %0d cycles after the %0d the other rules allow",
                     cmd_text(cmd), bundle, bundle - watch.pick, distance, watch.rd_bundle,
                     watch.rd_bundle - earliest, earliest));
      end
    end

    // With no other urgent read waiting, no normal ACT to the rank after the
    // PRE of the read or in the 5 cycles before its ACT. An ACT in the
    // bundle of the first pick is not held back.
    if (watch.act_index >= 0 && !urgent_overlap(watches, u)) begin
      preempt_note("urgent ACT windows checked with no other urgent read outstanding");
      for (int j = watch.act_index - 1; j >= 0 && dfi_bundle(j) > watch.pick; j--) begin
        cmd = u_mon.log_cmds[j].cmd;
        if (cmd.kind != CmdAct || cmd.rank != watch.where.rank || urgent_act(watches, j)) continue;
        bundle = dfi_bundle(j);
        if (bundle < dfi_bundle(watch.act_index) - 5 &&
            (watch.pre_index < 0 || bundle <= dfi_bundle(watch.pre_index)))
          continue;
        preempt_fail("normal ACT to the rank of an urgent read waiting for its ACT", watch,
                     $sformatf("%s in bundle %0d (P + %0d), urgent PRE in bundle %0d, ACT in bundle %0d",
                     cmd_text(cmd), bundle, bundle - watch.pick,
                     watch.pre_index < 0 ? -1 : dfi_bundle(watch.pre_index), dfi_bundle(watch.act_index)));
      end
    end

    // PRE and ACT against the device rules. The controller's own timing
    // checker may be a cycle or two more conservative, which the rule
    // allows, so the lag is measured, not failed. A row command ahead of a
    // maintenance command of the rank may have waited for its hold, so it
    // is not timed, and one after it is timed from it.
    begin
      for (int k = 0; k < 2; k++) begin
        int index;
        index = (k == 0) ? watch.pre_index : watch.act_index;
        if (index < 0 || is_cas(u_mon.log_cmds[index].cmd.kind)) continue;
        if (index < watch.maint_index) begin
          preempt_note("urgent row commands ahead of maintenance, not timed");
          continue;
        end
        earliest = preempt_earliest[index];
        if (earliest < watch.pick) earliest = watch.pick;
        if (watch.maint_index >= 0 && earliest <= dfi_bundle(watch.maint_index))
          earliest = dfi_bundle(watch.maint_index) + 1;
        free_at = free_bundle(index, earliest, dfi_bundle(index));
        if (free_at >= 0) begin
          preempt_note($sformatf("urgent %s later than the device rules allow", k == 0 ? "PRE" : "ACT"));
          if (dfi_bundle(index) - free_at > row_lag[k]) row_lag[k] = dfi_bundle(index) - free_at;
        end
      end
    end

    // The drain goes on while the read waits for its PRE or ACT. Another
    // urgent read whose row is open preempts the drain, so only a read that
    // waits alone is checked.
    if (watch.act_index >= 0 && !watch.maintenance && !watch.inside_refresh &&
        !urgent_overlap(watches, u)) begin
      for (int k = 0; k < 2; k++) begin
        longint wait_start;
        if (k == 0 && watch.pre_index < 0) continue;
        wait_start = watch.pick;
        if (k == 1 && watch.pre_index >= 0) wait_start = dfi_bundle(watch.pre_index);
        wait_end = dfi_bundle(k == 0 ? watch.pre_index : watch.act_index);
        if (wait_end - wait_start < 6) continue;
        writes_in_wait = 0;
        pending        = 0;
        for (int j = watch.rd_index; j >= 0 && dfi_bundle(j) > wait_start; j--) begin
          if (!is_write(u_mon.log_cmds[j].cmd.kind)) continue;
          if (dfi_bundle(j) <= wait_end) writes_in_wait++;
          else if (preempt_wr_txn.exists(j) && preempt_wr_txn[j].t_done >= 0 &&
                   preempt_wr_txn[j].t_done < wait_start && !same_bank(u_mon.log_cmds[j].cmd, watch.where) &&
                   row_open_since(j, wait_start))
            pending++;
        end
        preempt_note(k == 0 ? "waits for an urgent PRE of 6 cycles or more" :
                              "waits for an urgent ACT of 6 cycles or more");
        if (writes_in_wait != 0 || pending == 0) continue;
        if (k == 1)
          preempt_note("tolerated: drain stopped while an urgent read waited for its ACT");
        else
          preempt_fail("drain stopped while an urgent read waited for its PRE", watch, $sformatf(
                       "no write CAS from bundle %0d to %0d, %0d writes to open rows accepted before it went later",
                       wait_start, wait_end, pending));
      end
    end
  end

  foreach (preempt_count[name]) names.push_back(name);
  foreach (names[i]) $display("MEASURE %s: %s %0d", label, names[i], preempt_count[names[i]]);
  $display("MEASURE %s: urgent RD at most %0d cycles after the bundle the other rules allow", label,
           most_pushed);
  $display("MEASURE %s: urgent PRE at most %0d and ACT at most %0d cycles after a free bundle the device rules allow",
           label, row_lag[0], row_lag[1]);
  if (!preempt_count.exists("urgent reads checked")) tb_log::error("no urgent read was checked");
endtask

// =============================================================================
// Common steps
// =============================================================================

task automatic preempt_start(bit open_page, int refi = 0, int age_write = 0);
  tb_dram_cfg_t cfg;
  tb_ctrl_t     settings;
  cfg                     = ddr4_3200();
  settings                = ctrl_defaults();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 3;
  settings.qos_en         = 1;
  settings.page_policy0   = open_page ? 0 : 1;
  if (refi != 0) begin
    cfg.refi          = refi;
    cfg.check_refresh = 1;
  end else begin
    settings.refresh_en = 0;
  end
  if (age_write != 0) settings.age_write = age_write;
  start(cfg, settings);
  if (age_write == 0 && !model.urgent_checked)
    tb_log::error("the urgent bound is not checked with these settings");
  tight_pace();
  preempt_writes.delete();
  u_mon.log_cmds.delete();
  u_mon.log_on = 1'b1;
endtask

// One full-line write of port p to the line, unless another port holds it
function automatic bit preempt_write(int port, bit [29:0] line);
  tb_axi_txn txn;
  txn = line_txn(1'b1, line, rng.bits512(), '1, 8'(port));
  txn.build_segments();
  if (model.write_blocked(txn)) return 1'b0;
  preempt_writes[write_key(line)].push_back(txn);
  master[port].submit(txn);
  return 1'b1;
endfunction

// Urgent read of a line that no write touches, so it goes to the DRAM
function automatic tb_axi_txn preempt_read(int port, bit [29:0] line, ref tb_axi_txn reads[$]);
  tb_axi_txn txn;
  if (!model.known(line)) place_line(line);
  txn = line_txn(1'b0, line, '0, '1, 8'(reads.size() % 4));
  if (port != 3) txn.qos = 4'hF;
  reads.push_back(txn);
  master[port].submit(txn);
  return txn;
endfunction

// Write CAS commands to a bank on the DFI from a log index on
function automatic int bank_writes_since(int from, int rank, int bg, int ba);
  int count;
  count = 0;
  for (int i = from; i < u_mon.log_cmds.size(); i++)
    if (is_write(u_mon.log_cmds[i].cmd.kind) && u_mon.log_cmds[i].cmd.rank == rank &&
        u_mon.log_cmds[i].cmd.bg == bg && u_mon.log_cmds[i].cmd.ba == ba)
      count++;
  return count;
endfunction

// Writes to every bank but the excluded ones, one per port and cycle while
// fewer than open are outstanding. Half of them go to one home row per bank,
// so the drain holds row hits that need no ACT while an urgent read waits.
function automatic void drain_writes(int open, bit [15:0] excluded);
  int bank;
  int row;
  for (int p = 0; p < 3; p++) begin
    if (master[p].outstanding() >= open) continue;
    do bank = rng.below(16); while (excluded[bank]);
    row = rng.chance(50) ? 2000 + bank : 1000 + rng.below(900);
    void'(preempt_write(p, line_at(0, bank / 4, bank % 4, row, rng.below(128))));
  end
endfunction

task automatic drain_for(int cycles, int open, bit [15:0] excluded);
  for (int cycle = 0; cycle < cycles; cycle++) begin
    drain_writes(open, excluded);
    @(posedge clk);
  end
endtask

// =============================================================================
// urgent_preempt_row
// =============================================================================

// A write drain runs over every bank. One bank takes writes to row X, and
// after a few of them have reached the DFI an urgent read of row Y of that
// bank arrives while the drain goes on.
task automatic test_urgent_preempt_row();
  /*verilator no_inline_task*/
  tb_axi_txn reads[$];
  tb_axi_txn urgent;
  bit [15:0] target;
  int        rounds;
  int        bg;
  int        ba;
  int        mark;
  int        due;
  int        waited;

  preempt_start(1'b1);
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 32;
  for (int round = 0; round < rounds; round++) begin
    bg     = round % 4;
    ba     = (round / 4) % 4;
    target = 16'(1 << (4 * bg + ba));
    mark   = u_mon.log_cmds.size();
    due    = 1 + rng.below(6);
    for (int col = 0; col < 12; col++)
      void'(preempt_write(col % 3, line_at(0, bg, ba, 100 + round, col)));
    waited = 0;
    while (bank_writes_since(mark, 0, bg, ba) < due && waited < 2000) begin
      drain_writes(16, target);
      @(posedge clk);
      waited++;
    end
    repeat (rng.below(4)) begin
      drain_writes(16, target);
      @(posedge clk);
    end
    urgent = preempt_read(3, line_at(0, bg, ba, 600 + round, rng.below(128)), reads);
    while (!urgent.done && waited < 4000) begin
      drain_writes(16, target);
      @(posedge clk);
      waited++;
    end
    drain_for(40, 16, target);
    wait_idle();
  end
  wait_quiet(100);
  check_preempt(reads, "urgent_preempt_row");
endtask

// =============================================================================
// urgent_preempt_group
// =============================================================================

// Two urgent reads to two banks of one bank group, each bank with another
// row open and written by the drain, 0 to 3 cycles apart. The drain also
// writes the other banks of that group, so the last write before the reads
// is often in their group.
task automatic test_urgent_preempt_group();
  /*verilator no_inline_task*/
  tb_axi_txn reads[$];
  tb_axi_txn first;
  tb_axi_txn second;
  bit [15:0] target;
  int        rounds;
  int        bg;
  int        ba[2];
  int        mark;
  int        waited;
  int        gap;

  preempt_start(1'b1);
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 32;
  for (int round = 0; round < rounds; round++) begin
    bg     = round % 4;
    ba[0]  = rng.below(4);
    ba[1]  = (ba[0] + 1 + rng.below(3)) % 4;
    target = 16'((1 << (4 * bg + ba[0])) | (1 << (4 * bg + ba[1])));
    mark   = u_mon.log_cmds.size();
    for (int col = 0; col < 8; col++) begin
      void'(preempt_write(col % 3, line_at(0, bg, ba[0], 100 + round, col)));
      void'(preempt_write((col + 1) % 3, line_at(0, bg, ba[1], 100 + round, col)));
    end
    waited = 0;
    while ((bank_writes_since(mark, 0, bg, ba[0]) < 2 || bank_writes_since(mark, 0, bg, ba[1]) < 2) &&
           waited < 2000) begin
      drain_writes(16, target);
      @(posedge clk);
      waited++;
    end
    first = preempt_read(3, line_at(0, bg, ba[0], 600 + round, rng.below(128)), reads);
    gap   = rng.below(4);
    repeat (gap) begin
      drain_writes(16, target);
      @(posedge clk);
    end
    second = preempt_read(2, line_at(0, bg, ba[1], 600 + round, rng.below(128)), reads);
    while (!(first.done && second.done) && waited < 4000) begin
      drain_writes(16, target);
      @(posedge clk);
      waited++;
    end
    drain_for(40, 16, target);
    wait_idle();
  end
  wait_quiet(100);
  check_preempt(reads, "urgent_preempt_group");
endtask

// =============================================================================
// urgent_preempt_load, urgent_preempt_aged and urgent_preempt_refresh
// =============================================================================

// The urgent_bound load: ports 0 to 2 write random lines of the rank with
// 64 writes open each, port 3 keeps four urgent reads of random lines open.
task automatic preempt_load(int cycles, ref tb_axi_txn reads[$], output real occupancy);
  bit     [29:0] line;
  longint        data_start;
  tb_axi_txn     txn;
  data_start = u_mon.data_cycles;
  for (int cycle = 0; cycle < cycles; cycle++) begin
    for (int p = 0; p < 3; p++)
      if (master[p].outstanding() < 64) void'(preempt_write(p, random_line()));
    if (master[3].outstanding() < 4) begin
      line = random_line();
      if (!model.owners.exists(line)) txn = preempt_read(3, line, reads);
    end
    @(posedge clk);
  end
  occupancy = 100.0 * real'(u_mon.data_cycles - data_start) / real'(cycles);
  wait_idle();
  wait_quiet(100);
endtask

task automatic test_urgent_preempt_load();
  /*verilator no_inline_task*/
  tb_axi_txn reads[$];
  real       occupancy;
  int        cycles;
  bit        open_page;
  open_page = $test$plusargs("OPEN_PAGE");
  preempt_start(open_page, 12480);
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 3 * dram_cfg.refi / 4;
  preempt_load(cycles, reads, occupancy);
  $display("MEASURE urgent_preempt_load: data-bus occupancy %0.1f%% over %0d cycles (%s page policy)",
           occupancy, cycles, open_page ? "open" : "closed");
  check_preempt(reads, "urgent_preempt_load");
endtask

// AGE.write of 256 cycles under the saturating load makes aged writes
// common, so write slots fall due while urgent reads wait. The urgent bound
// of the model then does not apply, because it assumes the reset AGE values.
task automatic test_urgent_preempt_aged();
  /*verilator no_inline_task*/
  tb_axi_txn reads[$];
  real       occupancy;
  int        cycles;
  preempt_start(1'b0, 0, 256);
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 8000;
  preempt_load(cycles, reads, occupancy);
  $display("MEASURE urgent_preempt_aged: data-bus occupancy %0.1f%% over %0d cycles", occupancy, cycles);
  check_preempt(reads, "urgent_preempt_aged");
  if (!preempt_count.exists("aged writes picked while an urgent read waited"))
    tb_log::error("no aged write was picked while an urgent read waited");
endtask

// tREFI of 3120 nCK puts a REF every 780 cycles, so refreshes fall due
// while urgent reads wait in a drain
task automatic test_urgent_preempt_refresh();
  /*verilator no_inline_task*/
  tb_axi_txn reads[$];
  real       occupancy;
  int        cycles;
  preempt_start(1'b1, 3120);
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 8000;
  preempt_load(cycles, reads, occupancy);
  $display("MEASURE urgent_preempt_refresh: data-bus occupancy %0.1f%% over %0d cycles", occupancy,
           cycles);
  check_preempt(reads, "urgent_preempt_refresh");
  if (!preempt_count.exists("urgent reads inside a refresh"))
    tb_log::error("no urgent read waited across a refresh");
endtask
