// =============================================================================
// tb_row_audit.svh : causes of rows closed without a CAS
// =============================================================================

// A string from a conditional operator is padded to its width by the simulator
function automatic string choose(bit condition, string when_true, string when_false);
  if (condition) return when_true;
  return when_false;
endfunction

// Class levels of the scheduler, lowest first
typedef enum int {
  LevelNormal     = 0,
  LevelUrgent     = 1,
  LevelAged       = 2,
  LevelAgedUrgent = 3
} tb_level_e;

typedef enum int {
  ModeRead    = 0,
  ModeWrite   = 1,
  ModeTurning = 2,
  ModeIdle    = 3
} tb_mode_e;

// One queued line request as the model sees it at a given cycle
class tb_row_req;
  tb_axi_txn        txn;
  bit        [29:0] line;
  bit               write;
  bit               partial;
  tb_level_e        level;
  bit               unsure;
  longint           since;

  function string text();
    return $sformatf(
        "%s line %h level %s%s entered %0d (%s)",
        write ? "write" : "read",
        line,
        level.name(),
        unsure ? "?" : "",
        since,
        txn == null ? "-" : txn.text()
    );
  endfunction
endclass

// A row closed without a CAS, from its ACT to the first CAS of the next row
class tb_row_close;
  int        rank;
  int        bg;
  int        ba;
  int        row;
  longint    act;
  longint    close;
  bit        all_banks;
  tb_mode_e  mode_act;
  tb_mode_e  mode_close;
  bit        mode_sure;
  bit        bank_urgent;
  tb_row_req reqs        [$];
  tb_row_req hits        [$];
  tb_row_req misses      [$];
  longint    next_act         = -1;
  int        next_row;
  tb_row_req next;
  string     cause;
endclass

class tb_row_audit;
  tb_ref_model model;

  // Reach of the CAS commands that give the mode of a command
  int          mode_reach                          = 8;

  // Urgent work counts against an ACT once it entered this long before
  int          urgent_lead                         = 16;

  // Distance from a class threshold within which the level is unsure
  int          level_margin                        = 16;

  int          age_urgent                          = 32;

  // Rule faults and reopened rows fail the test only with +ROW_AUDIT_CHECK
  bit          checked                             = 1'b0;

  // Scrub and the page timer close or open rows for work the testbench cannot see
  bit          scrub_on;
  bit          page_timer_on;

  // Open row and CAS count per bank, 16 per rank
  bit          open             [32];
  int          rows             [32];
  longint      act_cycle        [32];
  int          cas_count        [32];

  // Closes waiting for the next ACT and its first CAS, per bank
  tb_row_close waiting          [32];

  // Closes by PREA waiting for the next command of their rank
  tb_row_close prea_waiting     [ 2]          [$];

  // Recent CAS commands, oldest first
  longint      cas_cycles       [ $];
  bit          cas_writes       [ $];

  // Last RD per line
  longint      last_rd[bit            [29:0]];

  // Results
  int          causes[string];
  int          closes;
  int          faults;
  int          reopens;
  tb_row_close examples[string];

  function new(tb_ref_model model);
    this.model = model;
  endfunction

  function void clear();
    foreach (waiting[b]) waiting[b] = null;
    foreach (prea_waiting[r]) prea_waiting[r].delete();
    causes.delete();
    examples.delete();
    closes  = 0;
    faults  = 0;
    reopens = 0;
  endfunction

  function void reset();
    foreach (open[b]) open[b] = 1'b0;
    foreach (waiting[b]) waiting[b] = null;
    foreach (prea_waiting[r]) prea_waiting[r].delete();
    cas_cycles.delete();
    cas_writes.delete();
    last_rd.delete();
  endfunction

  // ===========================================================================
  // Levels and mode
  // ===========================================================================

  // The mode of a command is sure when the last CAS up to it and the first
  // CAS from it, both within mode_reach cycles, have the same direction. A
  // queued urgent read turns the mode from the next bundle, before its own
  // RD, so the CAS seen before a command alone can show a mode already left.
  function tb_mode_e mode_at(longint cycle, output bit sure);
    int earlier;
    int later;
    earlier = -1;
    later   = -1;
    for (int i = cas_cycles.size() - 1; i >= 0 && cas_cycles[i] >= cycle - mode_reach; i--) begin
      if (cas_cycles[i] > cycle + mode_reach) continue;
      if (cas_cycles[i] >= cycle) later = int'(cas_writes[i]);
      else if (earlier < 0) earlier = int'(cas_writes[i]);
    end
    sure = (earlier >= 0 && earlier == later);
    if (earlier >= 0 && later >= 0 && earlier != later) return ModeTurning;
    if (earlier < 0 && later < 0) return ModeIdle;
    if (earlier < 0) return later ? ModeWrite : ModeRead;
    return earlier ? ModeWrite : ModeRead;
  endfunction

  // Aged once the age reaches the threshold. The entry of a write into its
  // queue lies between its AW and its B, so both ends are tried.
  function void age_level(longint young, longint old, int threshold, bit urgent,
                          output tb_level_e level, output bit unsure);
    bit aged_young = (young >= threshold);
    bit aged_old = (old >= threshold);
    if (aged_old) level = urgent ? LevelAgedUrgent : LevelAged;
    else level = urgent ? LevelUrgent : LevelNormal;
    if (aged_young != aged_old) unsure = 1'b1;
    if (old >= threshold - level_margin && old < threshold + level_margin) unsure = 1'b1;
    if (young >= threshold - level_margin && young < threshold + level_margin) unsure = 1'b1;
  endfunction

  function tb_row_req read_req(tb_axi_txn txn, bit [29:0] line, longint cycle);
    tb_row_req req;
    longint    lent;
    bit        urgent;
    longint    start;
    req       = new();
    req.txn   = txn;
    req.line  = line;
    req.since = txn.t_entry;
    urgent    = txn.urgent;
    start     = txn.t_entry;
    if (!urgent) begin
      lent = model.lend_time(txn, 0);
      if (lent >= 0 && lent <= cycle) begin
        urgent = 1'b1;
        if (lent > start) start = lent;
      end
      if (lent >= 0 && lent > cycle - level_margin && lent < cycle + level_margin)
        req.unsure = 1'b1;

      // The age of a lent line is taken from its lend, which the queue may count otherwise
      if (urgent && lent > txn.t_entry) req.unsure = 1'b1;
    end
    age_level(cycle - start, cycle - start, urgent ? age_urgent : model.age_read, urgent, req.level,
              req.unsure);
    return req;
  endfunction

  // The level that a read holds by its own class and age. The lends are left
  // out, because the model widens them to bound the urgent reads.
  function tb_row_req read_floor(tb_axi_txn txn, bit [29:0] line, longint cycle);
    tb_row_req req;
    req       = new();
    req.txn   = txn;
    req.line  = line;
    req.since = txn.t_entry;
    age_level(cycle - txn.t_entry, cycle - txn.t_entry, txn.urgent ? age_urgent : model.age_read,
              txn.urgent, req.level, req.unsure);
    return req;
  endfunction

  function tb_row_req write_req(tb_version version, bit [29:0] line, longint cycle);
    tb_row_req req;
    tb_axi_txn txn;
    longint    young;
    req       = new();
    txn       = version.txn;
    req.txn   = txn;
    req.line  = line;
    req.write = 1'b1;
    req.since = version.aw_cycle;
    if (txn == null) begin
      req.unsure = 1'b1;
      return req;
    end
    foreach (txn.segments[s])
    if (txn.segments[s].line == line && txn.segments[s].strb != '1) req.partial = 1'b1;
    young = (txn.t_done >= 0) ? cycle - txn.t_done : 0;
    age_level(young, cycle - txn.t_addr, txn.urgent ? age_urgent : model.age_write, txn.urgent,
              req.level, req.unsure);

    // A write is lent the class by an urgent read of its line, which the model does not follow
    if (!txn.urgent && model.line_reads.exists(line)) begin
      foreach (model.line_reads[line][i])
      if (model.open_read(
              model.line_reads[line][i]
          ) && model.line_reads[line][i].t_entry > txn.t_addr)
        req.unsure = 1'b1;
    end
    return req;
  endfunction

  // A read line waits for its RD from its entry, unless a queued write of
  // its line answers it. The loose form keeps reads that a write may answer,
  // because the write can enter its queue after the read.
  function bit read_waits(tb_axi_txn txn, bit [29:0] line, longint cycle, bit loose = 1'b0);
    if (txn.t_entry < 0 || txn.t_entry > cycle) return 1'b0;
    if (txn.t_done >= 0 && txn.t_done <= cycle) return 1'b0;
    if (last_rd.exists(line) && last_rd[line] >= txn.t_entry) return 1'b0;
    if (!loose && model.unwritten.exists(line))
      foreach (model.unwritten[line][k])
      if (model.unwritten[line][k].aw_cycle <= txn.t_entry) return 1'b0;
    return 1'b1;
  endfunction

  function bit same_row(bit [29:0] line, int rank, int bg, int ba, int row);
    tb_daddr_t where;
    where = model.map.decode(line);
    return (where.rank & 1) == rank && where.bg == bg && where.ba == ba &&
        where.row == (row & ((1 << model.map.row_bits) - 1));
  endfunction

  function bit same_bank(bit [29:0] line, int rank, int bg, int ba);
    tb_daddr_t where;
    where = model.map.decode(line);
    return (where.rank & 1) == rank && where.bg == bg && where.ba == ba;
  endfunction

  // Another open read of the line can pass its age or lend its class to a
  // request of the line, in an order that the testbench cannot see, and so
  // can a read of another ID of a port with interleaving off
  function bit level_shared(tb_axi_txn txn, bit [29:0] line);
    if (txn != null && model.interleave_off[txn.port&3]) return 1'b1;
    if (!model.line_reads.exists(line)) return 1'b0;
    foreach (model.line_reads[line][i])
    if (model.line_reads[line][i] != txn && model.open_read(model.line_reads[line][i])) return 1'b1;
    return 1'b0;
  endfunction

  // Known requests that wait for the row, reads and then writes. For the
  // rule check the reads that a write may answer are kept, and each read is
  // taken at its own level.
  function void row_requests(int rank, int bg, int ba, int row, longint cycle,
                             ref tb_row_req reqs[$], input bit rule = 1'b0);
    tb_axi_txn txn;
    tb_row_req req;
    reqs.delete();
    model.lend_found.delete();
    foreach (model.open_requests[uid]) begin
      txn = model.open_requests[uid];
      if (txn.write || txn.dropped || txn.decerr) continue;
      foreach (txn.segments[s]) begin
        if (!same_row(txn.segments[s].line, rank, bg, ba, row)) continue;
        if (!read_waits(txn, txn.segments[s].line, cycle, rule)) continue;
        if (rule) reqs.push_back(read_floor(txn, txn.segments[s].line, cycle));
        else reqs.push_back(read_req(txn, txn.segments[s].line, cycle));
      end
    end
    foreach (model.unwritten[line]) begin
      if (!same_row(line, rank, bg, ba, row)) continue;
      foreach (model.unwritten[line][k]) begin
        req = write_req(model.unwritten[line][k], line, cycle);

        // A partial write reads its line first, unless an older full write gives it
        if (req.partial && k == 0 && !(last_rd.exists(line) && last_rd[line] >= req.since))
          req.write = 1'b0;
        reqs.push_back(req);
      end
    end
  endfunction

  // Known requests of the bank for other rows, any of which can be the miss
  // that closed the row. A partial write is a miss of both directions,
  // because it reads its line before it writes it.
  function void bank_misses(int rank, int bg, int ba, int row, longint cycle,
                            ref tb_row_req misses[$]);
    tb_axi_txn txn;
    tb_row_req req;
    bit [29:0] line;
    misses.delete();
    model.lend_found.delete();
    foreach (model.open_requests[uid]) begin
      txn = model.open_requests[uid];
      if (txn.write || txn.dropped || txn.decerr) continue;
      foreach (txn.segments[s]) begin
        line = txn.segments[s].line;
        if (!same_bank(line, rank, bg, ba) || same_row(line, rank, bg, ba, row)) continue;
        if (!read_waits(txn, line, cycle, 1'b1)) continue;
        req = read_req(txn, line, cycle);
        if (level_shared(txn, line)) req.unsure = 1'b1;
        misses.push_back(req);
      end
    end
    foreach (model.unwritten[line]) begin
      if (!same_bank(line, rank, bg, ba) || same_row(line, rank, bg, ba, row)) continue;
      foreach (model.unwritten[line][k]) begin
        if (model.unwritten[line][k].aw_cycle > cycle) continue;
        req = write_req(model.unwritten[line][k], line, cycle);
        if (level_shared(null, line)) req.unsure = 1'b1;
        misses.push_back(req);
        if (req.partial) begin
          req       = write_req(model.unwritten[line][k], line, cycle);
          req.write = 1'b0;
          req.unsure |= level_shared(null, line);
          misses.push_back(req);
        end
      end
    end
  endfunction

  // Urgent work queued in a bank for another row
  function bit bank_has_urgent(int rank, int bg, int ba, int row, longint cycle);
    tb_row_req reqs  [$];
    tb_daddr_t where;
    tb_axi_txn txn;
    foreach (model.open_requests[uid]) begin
      txn = model.open_requests[uid];
      if (txn.write || txn.dropped || txn.decerr || !txn.urgent) continue;
      foreach (txn.segments[s]) begin
        where = model.map.decode(txn.segments[s].line);
        if ((where.rank & 1) != rank || where.bg != bg || where.ba != ba) continue;
        if (same_row(txn.segments[s].line, rank, bg, ba, row)) continue;
        if (read_waits(txn, txn.segments[s].line, cycle)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Commands, called for each DFI phase before the model sees them
  // ===========================================================================

  function void note_command(tb_cmd_t cmd, longint cycle);
    int          rank = cmd.rank & 1;
    int          bank = 16 * rank + 4 * cmd.bg + cmd.ba;
    tb_row_close entry;
    case (cmd.kind)
      CmdAct: begin
        open[bank]      = 1'b1;
        rows[bank]      = cmd.row;
        act_cycle[bank] = cycle;
        cas_count[bank] = 0;
        if (waiting[bank] != null && waiting[bank].next_act < 0) begin
          waiting[bank].next_act = cycle;
          waiting[bank].next_row = cmd.row;
        end
        while (prea_waiting[rank].size() != 0) finish_prea(prea_waiting[rank].pop_front(), "ACT");
      end
      CmdRd, CmdRda, CmdWr, CmdWra: begin
        note_cas(cmd, bank, cycle);
        if (cmd.kind inside {CmdRda, CmdWra}) open[bank] = 1'b0;
      end
      CmdPre: begin
        if (open[bank] && cas_count[bank] == 0) close_row(rank, cmd.bg, cmd.ba, cycle, 1'b0);
        open[bank] = 1'b0;
      end
      CmdPrea: begin
        for (int g = 0; g < 4; g++) begin
          for (int b = 0; b < 4; b++) begin
            if (open[16*rank+4*g+b] && cas_count[16*rank+4*g+b] == 0)
              close_row(rank, g, b, cycle, 1'b1);
            open[16*rank+4*g+b] = 1'b0;
          end
        end
      end
      CmdRef, CmdSre, CmdMrs, CmdZqcs, CmdZqcl: begin
        while (prea_waiting[rank].size() != 0)
        finish_prea(prea_waiting[rank].pop_front(), cmd.kind.name());
      end
      default: ;
    endcase
  endfunction

  function void note_cas(tb_cmd_t cmd, int bank, longint cycle);
    tb_daddr_t where;
    bit [29:0] line;
    tb_row_close entry;
    cas_count[bank]++;
    cas_cycles.push_back(cycle);
    cas_writes.push_back(is_write(cmd.kind));
    while (cas_cycles.size() > 0 && cycle - cas_cycles[0] > 4096) begin
      void'(cas_cycles.pop_front());
      void'(cas_writes.pop_front());
    end
    if (!open[bank]) return;

    where.rank = cmd.rank & 1;
    where.bg   = cmd.bg;
    where.ba   = cmd.ba;
    where.row  = rows[bank];
    where.col  = cmd.col >> 3;
    line       = model.map.encode(where);

    entry      = waiting[bank];
    if (entry != null && entry.next_act >= 0 && cas_count[bank] == 1) begin
      waiting[bank] = null;
      entry.next    = served_request(line, is_write(cmd.kind), entry.close, cycle);
      classify(entry);
    end
    if (!is_write(cmd.kind)) last_rd[line] = cycle;
  endfunction

  // The request that a CAS serves, with its level at the close. A RD with
  // no known read waiting is an RMW read of a partial write or a scrub read.
  function tb_row_req served_request(bit [29:0] line, bit write, longint close, longint cycle);
    tb_axi_txn txn;
    tb_axi_txn oldest;
    tb_row_req req;
    if (write) begin
      if (!model.unwritten.exists(line)) return null;
      return write_req(model.unwritten[line][0], line, close);
    end
    oldest = null;
    foreach (model.open_requests[uid]) begin
      txn = model.open_requests[uid];
      if (txn.write || txn.dropped || txn.decerr) continue;
      foreach (txn.segments[s]) begin
        if (txn.segments[s].line != line || !read_waits(txn, line, cycle)) continue;
        if (oldest == null || txn.t_entry < oldest.t_entry) oldest = txn;
      end
    end
    model.lend_found.delete();
    if (oldest != null) return read_req(oldest, line, close);
    if (!model.unwritten.exists(line)) return null;
    req       = write_req(model.unwritten[line][0], line, close);
    req.write = 1'b0;
    return req;
  endfunction

  function void close_row(int rank, int bg, int ba, longint cycle, bit all_banks);
    tb_row_close entry;
    bit          sure;
    int          bank = 16 * rank + 4 * bg + ba;
    if (waiting[bank] != null) begin
      if (!near_alert(waiting[bank]) && rule_broken(waiting[bank])) rule_fault(waiting[bank]);
      else if (waiting[bank].row == rows[bank])
        count(waiting[bank], "PRE, the same row opened again and closed without a CAS again");
      else count(waiting[bank], "PRE, next row closed without a CAS as well");
      waiting[bank] = null;
    end
    entry           = new();
    entry.rank      = rank;
    entry.bg        = bg;
    entry.ba        = ba;
    entry.row       = rows[bank];
    entry.act       = act_cycle[bank];
    entry.close     = cycle;
    entry.all_banks = all_banks;
    entry.mode_act  = mode_at(entry.act, sure);
    row_requests(rank, bg, ba, entry.row, cycle, entry.reqs);
    closes++;
    if (all_banks) begin
      prea_waiting[rank].push_back(entry);
      return;
    end
    row_requests(rank, bg, ba, entry.row, cycle, entry.hits, 1'b1);
    bank_misses(rank, bg, ba, entry.row, cycle, entry.misses);
    entry.bank_urgent = bank_has_urgent(rank, bg, ba, entry.row, entry.act - urgent_lead);
    waiting[bank] = entry;
  endfunction

  // ===========================================================================
  // Causes
  // ===========================================================================

  function bit near_alert(tb_row_close entry);
    longint recovery = model.alert_recovery_cycles();
    foreach (model.alert_samples[a])
    if (model.alert_samples[a] + recovery >= entry.act && model.alert_samples[a] <= entry.close + 16)
      return 1'b1;
    return 1'b0;
  endfunction

  function void count(tb_row_close entry, string cause);
    entry.cause = cause;
    if (causes.exists(cause)) causes[cause]++;
    else causes[cause] = 1;
    if (!examples.exists(cause)) examples[cause] = entry;
  endfunction

  function void finish_prea(tb_row_close entry, string next);
    entry.mode_close = mode_at(entry.close, entry.mode_sure);
    if (near_alert(entry)) count(entry, "PREA in an alert recovery");
    else if (next == "CmdRef") count(entry, "PREA before REF");
    else if (next == "ACT") count(entry, "PREA with no maintenance command before the next ACT");
    else count(entry, $sformatf("PREA before %s", next.substr(3, next.len() - 1)));
  endfunction

  function string mode_text(tb_mode_e mode);
    case (mode)
      ModeRead:    return "reads";
      ModeWrite:   return "writes";
      ModeTurning: return "turning";
      default:     return "no CAS";
    endcase
  endfunction

  // A miss of level c may close a row only while the bank holds no hit of
  // its own direction at c or above, and no hit of the other direction that
  // is of the current mode or above c
  function bit blocks(tb_row_req hit, tb_row_req miss, tb_mode_e mode);
    if (hit.write == miss.write) return hit.level >= miss.level;
    if (mode == (hit.write ? ModeWrite : ModeRead)) return 1'b1;
    return hit.level > miss.level;
  endfunction

  // A hit outranks a miss of its own direction from the same level, and one
  // of the other direction from a higher level, whatever the mode. A miss of
  // unsure level is taken at the top level.
  function bit outranks(tb_row_req hit, tb_row_req miss);
    tb_level_e top = miss.unsure ? LevelAgedUrgent : miss.level;
    if (hit.write == miss.write) return hit.level >= top;
    return hit.level > top;
  endfunction

  // The ACT was for one of the requests of the row that had entered by then,
  // and that request was still queued at the PRE, since its bank had no CAS.
  // The PRE is against the row rule when every request of the row outranks
  // every known miss of the bank. The testbench cannot see when a line enters
  // its queue or which mode the PRE was picked in, so both are left out.
  function bit rule_broken(tb_row_close entry);
    bit opener;
    if (scrub_on || page_timer_on) return 1'b0;
    if (entry.hits.size() == 0 || entry.misses.size() == 0) return 1'b0;
    opener = 1'b0;
    foreach (entry.hits[i]) begin
      if (entry.hits[i].unsure || entry.hits[i].partial) return 1'b0;
      if (entry.hits[i].since <= entry.act) opener = 1'b1;
      foreach (entry.misses[j]) if (!outranks(entry.hits[i], entry.misses[j])) return 1'b0;
    end
    return opener;
  endfunction

  // A row opened again for its own requests counts under the reopen check
  function void rule_fault(tb_row_close entry);
    if (entry.next_row == entry.row) begin
      count(entry, "PRE, the same row opened again, against the row rules");
      reopens++;
      fault(entry, "row closed without a CAS against the row rules and opened again", checked);
    end else begin
      count(entry, "PRE fault: every request of the row outranks every miss of the bank");
      faults++;
      fault(entry, "row closed without a CAS against the row rules", checked);
    end
  endfunction

  function void classify(tb_row_close entry);
    tb_row_req hit;
    tb_row_req miss = entry.next;
    bit        every;
    bit        any;
    bit        sure;
    bit        off_mode;
    string     cause;
    entry.mode_close = mode_at(entry.close, entry.mode_sure);
    if (near_alert(entry)) begin
      count(entry, "PRE in an alert recovery");
      return;
    end

    // Rule test
    if (rule_broken(entry)) begin
      rule_fault(entry);
      return;
    end

    // Other causes
    if (entry.reqs.size() == 0) begin
      count(entry, "PRE, no known request of the row (scrub, RMW or forward)");
      return;
    end
    if (miss == null) begin
      count(entry, "PRE, next row for no known request (scrub)");
      return;
    end

    // The same row opened again by the next ACT of its bank, for a request
    // that was queued before the close
    if (entry.next_row == entry.row) begin
      sure = !miss.unsure && miss.since <= entry.act - urgent_lead;
      count(entry, $sformatf("PRE, the same row opened again%s", choose(sure, "", " (unsure)")));
      if (sure) begin
        reopens++;
        fault(entry, "row closed without a CAS and opened again", checked);
      end
      return;
    end
    if (miss.since > entry.close) begin
      count(entry, "PRE, next row for a request that came later");
      return;
    end

    // The miss served first in the next row against the requests of the
    // closed row, in the mode read from the CAS commands around the PRE
    every = 1'b1;
    any = 1'b0;
    sure = entry.mode_sure && !miss.unsure;
    off_mode = 1'b1;
    foreach (entry.reqs[i]) begin
      hit = entry.reqs[i];
      if (blocks(hit, miss, entry.mode_close)) any = 1'b1;
      else every = 1'b0;
      if (hit.unsure || hit.partial) sure = 1'b0;
      if (entry.mode_close == (hit.write ? ModeWrite : ModeRead)) off_mode = 1'b0;
    end
    hit = entry.reqs[0];

    if (every) begin
      if (hit.write == miss.write) cause = "equal or lower class miss of the same direction";
      else if (entry.mode_close == (hit.write ? ModeWrite : ModeRead))
        cause = "miss of the other direction, hit of the mode";
      else cause = "miss of the other direction, hit of a higher class";
      if (!sure) cause = {cause, " (unsure)"};
      count(entry, $sformatf("PRE, next miss held by the rule: %s", cause));
    end else if (any) begin
      count(entry, "PRE, requests of the row on both sides of the rule (unsure)");
    end else if (off_mode && entry.mode_act != ModeTurning && entry.mode_act != ModeIdle &&
                 entry.mode_act != (hit.write ? ModeWrite : ModeRead)) begin
      if (entry.bank_urgent && urgent_free(entry))
        count(entry, $sformatf(
              "ACT of the other direction in a bank with urgent work%s",
              choose(
                  act_sure(entry), "", " (unsure)"
              )
              ));
      else count(entry, "ACT of the other direction, closed for a miss of the mode");
    end else if (off_mode) begin
      count(entry, "mode turned before the CAS, closed for a miss of the new mode");
    end else begin
      count(entry, $sformatf(
            "higher-class miss, %s row of %s",
            choose(
                miss.write, "write", "read"
            ),
            choose(
                hit.write, "writes", "reads"
            )
            ));
    end
  endfunction

  function bit urgent_free(tb_row_close entry);
    foreach (entry.reqs[i])
    if (entry.reqs[i].level inside {LevelUrgent, LevelAgedUrgent}) return 1'b0;
    return 1'b1;
  endfunction

  // The mode at the ACT and the levels of the row are certain
  function bit act_sure(tb_row_close entry);
    bit sure;
    void'(mode_at(entry.act, sure));
    foreach (entry.reqs[i]) if (entry.reqs[i].unsure || entry.reqs[i].partial) sure = 1'b0;
    return sure;
  endfunction

  function void fault(tb_row_close entry, string what, bit enabled);
    if (!enabled) return;
    tb_log::error($sformatf(
                  "%s: rank %0d bg %0d ba %0d row %h, ACT %0d, PRE %0d (%s), next ACT %0d row %h",
                  what,
                  entry.rank,
                  entry.bg,
                  entry.ba,
                  entry.row,
                  entry.act,
                  entry.close,
                  mode_text(
                      entry.mode_close
                  ),
                  entry.next_act,
                  entry.next_row
                  ));
    foreach (entry.hits[i]) $display("       hit %s", entry.hits[i].text());
    foreach (entry.misses[i]) $display("       miss %s", entry.misses[i].text());
    if (entry.next != null) $display("       next %s", entry.next.text());
  endfunction

  // ===========================================================================
  // Report
  // ===========================================================================

  function void report(string name, longint unused);
    int waiting_count;
    waiting_count = 0;
    foreach (waiting[b]) if (waiting[b] != null) waiting_count++;
    foreach (prea_waiting[r]) waiting_count += prea_waiting[r].size();
    $display(
        "MEASURE %s rows closed without a CAS by cause (%0d rows, %0d by the monitor, %0d still open at the end, %0d rule faults, %0d reopened rows, %s%s):",
        name, closes, unused, waiting_count, faults, reopens, choose(checked, "checked", "measured"
        ), choose(scrub_on || page_timer_on, ", rule not tried under scrub or the page timer", ""));
    foreach (causes[cause]) $display("MEASURE   %6d  %s", causes[cause], cause);
    foreach (examples[cause]) begin
      $display(
          "MEASURE   example of %s: rank %0d bg %0d ba %0d row %h, ACT %0d (%s), close %0d (%s), next ACT %0d",
          cause, examples[cause].rank, examples[cause].bg, examples[cause].ba, examples[cause].row,
          examples[cause].act, mode_text(examples[cause].mode_act), examples[cause].close,
          mode_text(examples[cause].mode_close), examples[cause].next_act);
      foreach (examples[cause].reqs[i])
      if (i < 3) $display("MEASURE       hit %s", examples[cause].reqs[i].text());
      if (examples[cause].next != null)
        $display("MEASURE       miss %s", examples[cause].next.text());
    end
  endfunction
endclass
