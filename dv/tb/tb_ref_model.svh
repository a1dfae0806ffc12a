// =============================================================================
// tb_ref_model.svh : memory image, ordering windows and completion bounds
// =============================================================================

class tb_line_history;
  tb_version versions[$];
endclass

// Outstanding writes of one line, from submission to B
class tb_line_owner;
  int       port;
  bit [7:0] id;
  int       count;
endclass

class tb_ref_model;
  tb_addr_map     map;
  tb_line_history image[bit               [29:0]];
  tb_line_owner   owners[bit              [29:0]];
  int             last_seen[bit           [39:0]];

  // Class bounds, controller cycles
  int             age_read                         = 1024;
  int             age_write                        = 2048;
  int             normal_buffer_lines              = 20;
  int             normal_line_cycles               = 4;
  int             urgent_bound                     = 128;
  int             urgent_free_lines                = 3;
  int             urgent_line_cycles               = 4;
  bit             urgent_checked                   = 1'b1;
  bit             older_checked;
  int             rfc_cycles                       = 140;
  bit             urgent_port_en;
  int             urgent_port;
  bit             qos_en;
  int             qos_thresh                       = 11;
  bit             interleave_off                   [4];

  // Alert recovery term of the urgent bound, controller cycles
  int             alert_window                     = 10;
  int             alert_quiet                      = 52;
  int             rp_cycles                        = 6;
  int             mod_cycles                       = 6;
  int             rcd_cycles                       = 6;
  int             faw_cycles                       = 9;
  int             ranks                            = 1;
  longint         alert_samples      [$];

  // Results
  longint         max_read_latency;
  longint         max_urgent_latency;
  longint         max_urgent_bound;
  longint         min_urgent_margin                = 1 << 30;
  int unsigned    urgent_alert_reads;
  int unsigned    urgent_promoted_reads;
  int unsigned    urgent_promoted_lines;
  int unsigned    urgent_write_reads;
  int unsigned    urgent_write_lines;
  int             urgent_write_most;
  int unsigned    writes_unmatched;
  longint         older_worst;
  longint         max_write_latency;
  longint         min_write_margin                 = 1 << 30;
  longint         write_margin_latency;
  longint         write_margin_bound;
  longint         min_read_margin                  = 1 << 30;
  longint         read_margin_latency;
  longint         read_margin_bound;
  string          read_margin_terms;
  int unsigned    urgent_reads;
  int unsigned    reads_checked;
  int unsigned    writes_checked;
  int unsigned    beats_checked;
  int             coverage[string];

  // ZQCS per rank, counted by the testbench, and their values at each AR
  longint         zq_seen[2];
  longint         zq_mark[int unsigned];

  // Regulator rate per port, 0 while the regulator is disabled, and the
  // requests of each port from their address handshake until well after
  // their completion
  int             regul_rate[4];
  tb_axi_txn      port_txns[4][$];
  int             port_urgent[4];

  // REF cycles per rank while they run, and REF commands per rank
  longint         ref_cycles[2][$];
  longint         ref_count [2];

  // First and last cycle of every update handshake
  longint         update_first[$];
  longint         update_last [$];
  bit             update_on;

  // Line requests in the order of their address handshakes
  bit             trace_on;
  tb_trace_t      trace              [$];

  // Reads of each line from their address handshake until well after
  // their completion, and the lines promoted ahead of the last urgent read
  tb_axi_txn      line_reads         [bit [29:0]][$];
  int             promoted_lines;

  // Lend times by read and depth, valid for one urgent_lines_ahead scan
  longint         lend_found         [longint];

  // Reads counted in B_old or L_U of the last urgent read checked
  tb_axi_txn      waited_reads       [$];

  // Writes of each line not yet issued on the DFI, oldest first, and the row
  // that the last ACT opened in each bank
  tb_version      unwritten          [bit [29:0]][$];
  int             open_rows          [int];

  // Requests from their address handshake to their completion, and reads in
  // the order of their entry until well after their completion
  tb_axi_txn      open_requests      [int unsigned];
  tb_axi_txn      entered_reads      [$];

  function new(tb_addr_map map);
    this.map = map;
  endfunction

  function void hit(string name, int count = 1);
    if (coverage.exists(name)) coverage[name] += count;
    else coverage[name] = count;
  endfunction

  function void reset();
    image.delete();
    owners.delete();
    last_seen.delete();
    unwritten.delete();
    open_rows.delete();
  endfunction

  function bit is_urgent(tb_axi_txn txn);
    return (urgent_port_en && txn.port == urgent_port) || (qos_en && int'(txn.qos) > qos_thresh);
  endfunction

  // ===========================================================================
  // Image access for tests
  // ===========================================================================

  function bit known(bit [29:0] line);
    return image.exists(line) && image[line].versions.size() != 0;
  endfunction

  function tb_version newest(bit [29:0] line);
    if (!known(line)) return null;
    return image[line].versions[image[line].versions.size()-1];
  endfunction

  // Content placed by the backdoor counts as written long ago
  function void preset(bit [29:0] line, bit [511:0] data, bit [7:0] ue = '0);
    tb_version version;
    version          = new();
    version.data     = data;
    version.ue       = ue;
    version.aw_cycle = longint'(tb_log::cycle);
    version.b_cycle  = longint'(tb_log::cycle);
    version.port     = -1;
    if (!image.exists(line)) image[line] = new();
    image[line].versions.push_back(version);
  endfunction

  function void forget(bit [29:0] line);
    image.delete(line);
  endfunction

  // ===========================================================================
  // Stimulus side
  // ===========================================================================

  // A write may not overlap an outstanding write of another port, or of the
  // same port under another ID, because the order of those is free
  function bit write_blocked(tb_axi_txn txn);
    if (txn.decerr) return 1'b0;
    foreach (txn.segments[s]) begin
      if (owners.exists(txn.segments[s].line)) begin
        if (owners[txn.segments[s].line].port != txn.port) return 1'b1;
        if (owners[txn.segments[s].line].id != txn.id) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void on_submit(tb_axi_txn txn);
    txn.decerr = !map.in_range(txn.addr);
    txn.urgent = is_urgent(txn);
    txn.build_segments();
    if (!txn.write || txn.decerr) return;
    foreach (txn.segments[s]) begin
      if (!owners.exists(txn.segments[s].line)) begin
        owners[txn.segments[s].line]      = new();
        owners[txn.segments[s].line].port = txn.port;
        owners[txn.segments[s].line].id   = txn.id;
      end
      owners[txn.segments[s].line].count++;
    end
  endfunction

  function void release_owner(tb_axi_txn txn);
    if (!txn.write || txn.decerr) return;
    foreach (txn.segments[s]) begin
      if (owners.exists(txn.segments[s].line)) begin
        owners[txn.segments[s].line].count--;
        if (owners[txn.segments[s].line].count <= 0) owners.delete(txn.segments[s].line);
      end
    end
  endfunction

  function void record(tb_axi_txn txn);
    tb_trace_t entry;
    if (!trace_on || txn.decerr) return;
    foreach (txn.segments[s]) begin
      entry.write = txn.write;
      entry.where = map.decode(txn.segments[s].line);
      trace.push_back(entry);
    end
  endfunction

  function void on_ar(tb_axi_txn txn);
    tb_daddr_t where;
    record(txn);
    note_request(txn);
    note_lend(txn);
    note_open(txn);
    if (txn.decerr || txn.segments.size() == 0) return;
    note_line_reads(txn);
    where = map.decode(txn.segments[0].line);
    zq_mark[txn.uid] = zq_seen[where.rank];
  endfunction

  function void note_refresh(int rank, longint cycle);
    ref_count[rank]++;
    while (ref_cycles[rank].size() > 0 && cycle - ref_cycles[rank][0] >= rfc_cycles)
      void'(ref_cycles[rank].pop_front());
    ref_cycles[rank].push_back(cycle);
  endfunction

  function void request_ranks(tb_axi_txn txn, output bit ranks[2]);
    tb_daddr_t where;
    ranks = '{1'b0, 1'b0};
    foreach (txn.segments[s]) begin
      where = map.decode(txn.segments[s].line);
      ranks[where.rank & 1] = 1'b1;
    end
  endfunction

  // Ranks whose REF counts in the bound of a request, with the ranks of the
  // older reads of an urgent read's ID
  function void bound_ranks(tb_axi_txn txn, output bit ranks[2]);
    request_ranks(txn, ranks);
    for (int r = 0; r < 2; r++) ranks[r] |= txn.old_ranks[r];
  endfunction

  // A REF of a rank of the request that is still running when the bound
  // starts counts like one issued later. The REF counter is sampled in the
  // same cycle, so a REF of that cycle is among the running ones.
  function int refresh_running(tb_axi_txn txn, longint start);
    bit ranks[2];
    int running;
    bound_ranks(txn, ranks);
    running = 0;
    for (int r = 0; r < 2; r++) begin
      if (!ranks[r]) continue;
      foreach (ref_cycles[r][i]) begin
        if (ref_cycles[r][i] <= start && start - ref_cycles[r][i] < rfc_cycles) begin
          hit("refresh running at the start of a bound");
          running++;
          break;
        end
      end
    end
    return running;
  endfunction

  // tRFC for every REF to a rank of the request since its mark. A REF to the
  // other rank does not count.
  function longint refresh_term(tb_axi_txn txn);
    bit     ranks[2];
    longint count;
    bound_ranks(txn, ranks);
    count = txn.ref_running;
    for (int r = 0; r < 2; r++) if (ranks[r]) count += ref_count[r] - txn.ref_marks[r];
    return rfc_cycles * count;
  endfunction

  function void note_update(bit high, longint cycle);
    if (high && !update_on) begin
      update_first.push_back(cycle);
      update_last.push_back(cycle);
    end else if (high) begin
      update_last[update_last.size()-1] = cycle;
    end
    update_on = high;
  endfunction

  // Each update high between the start and the end of a bound adds its whole
  // high time and ALERT.window + 34 cycles
  function longint update_term(longint start, longint stop);
    longint extra;
    extra = 0;
    foreach (update_first[u]) begin
      if (update_first[u] > stop || update_last[u] < start) continue;
      extra += update_last[u] - update_first[u] + 1 + alert_window + 34;
    end
    if (extra > 0) hit("bound extended by an update");
    return extra;
  endfunction

  function void note_request(tb_axi_txn txn);
    int        port = txn.port & 3;
    tb_axi_txn old;
    while (port_txns[port].size() > 0 && port_txns[port][0].t_done >= 0 &&
           txn.t_addr - port_txns[port][0].t_done > 100_000) begin
      old = port_txns[port].pop_front();
      if (old.urgent) port_urgent[port]--;
    end
    port_txns[port].push_back(txn);
    if (txn.urgent) port_urgent[port]++;
  endfunction

  // A normal request of a regulated port can wait for the bucket to refill
  // for its own lines, for every other normal line of the port that was open
  // during its interval and for one line of debt
  function longint regulator_term(tb_axi_txn txn);
    int     port = txn.port & 3;
    longint lines;
    if (regul_rate[port] == 0 || txn.urgent || txn.decerr) return 0;
    lines = txn.lines() + 1;
    foreach (port_txns[port][i]) begin
      if (port_txns[port][i] == txn || port_txns[port][i].urgent || port_txns[port][i].decerr)
        continue;
      if (port_txns[port][i].t_done >= 0 && port_txns[port][i].t_done < txn.t_addr) continue;
      lines += port_txns[port][i].lines();
    end
    hit("bound extended by a regulator");
    return (256 * lines + regul_rate[port] - 1) / regul_rate[port];
  endfunction

  // ===========================================================================
  // Urgent load of the channel
  // ===========================================================================

  function bit open_read(tb_axi_txn txn);
    return !txn.write && !txn.decerr && !txn.dropped && txn.t_done < 0;
  endfunction

  // A read is in the urgent class from the first cycle in which it or a read
  // of its port and ID is urgent while both are outstanding
  function void note_lend(tb_axi_txn txn);
    int port = txn.port & 3;
    if (txn.write || txn.decerr) return;
    if (txn.urgent) txn.t_lent = txn.t_addr;

    // Skip the scan when it can change nothing, because a port can hold
    // tens of thousands of requests
    if (!txn.urgent && port_urgent[port] == 0) return;
    foreach (port_txns[port][i]) begin
      if (port_txns[port][i] == txn || !open_read(port_txns[port][i])) continue;
      if (port_txns[port][i].id != txn.id) continue;
      if (txn.urgent && port_txns[port][i].t_lent < 0) port_txns[port][i].t_lent = txn.t_addr;
      if (port_txns[port][i].urgent && txn.t_lent < 0) txn.t_lent = txn.t_addr;
    end
  endfunction

  function void note_line_reads(tb_axi_txn txn);
    bit [29:0] line;
    foreach (txn.segments[s]) begin
      line = txn.segments[s].line;
      while (line_reads.exists(line) && line_reads[line].size() > 0 &&
             line_reads[line][0].t_done >= 0 && txn.t_addr - line_reads[line][0].t_done > 100_000)
        void'(line_reads[line].pop_front());
      line_reads[line].push_back(txn);
    end
  endfunction

  // First cycle in which a read is urgent or lent the class, -1 if never.
  // Besides the lends of its port and ID, a read is lent the class by every
  // younger read of one of its lines that is urgent or lent while the read
  // is still outstanding. Entry order stands in for queue order, and reads
  // that enter in the same cycle lend to each other, which can only widen
  // the bound.
  function longint lend_time(tb_axi_txn read, int depth);
    tb_axi_txn younger;
    longint    earliest;
    longint    from;
    longint    key;
    bit [29:0] line;
    earliest = read.t_lent;
    if (depth > 4) return earliest;
    key = {read.uid, 32'(depth)};
    if (lend_found.exists(key)) return lend_found[key];
    foreach (read.segments[s]) begin
      line = read.segments[s].line;
      if (!line_reads.exists(line)) continue;
      foreach (line_reads[line][i]) begin
        younger = line_reads[line][i];
        if (younger == read || younger.dropped || younger.t_entry < read.t_entry) continue;

        // A lend never starts before the lender's entry, so a read that
        // entered after this one ended or after the earliest time found so
        // far changes nothing and its own lends need not be searched
        if (read.t_done >= 0 && younger.t_entry >= read.t_done) continue;
        if (earliest >= 0 && younger.t_entry >= earliest) continue;
        from = lend_time(younger, depth + 1);
        if (from < 0) continue;
        if (from < younger.t_entry) from = younger.t_entry;
        if (read.t_done >= 0 && read.t_done <= from) continue;
        if (earliest < 0 || from < earliest) earliest = from;
      end
    end
    lend_found[key] = earliest;
    return earliest;
  endfunction

  // Lines of every read of the channel that entered its port tables no later
  // than the urgent read, was still outstanding then, and was urgent or lent
  // at some time before the urgent read completed, whether by its port and
  // ID or by a line. Reads of its own port and ID are left out, because
  // B_old already holds them, but they are kept with the counted reads for
  // the writes that they wait for.
  function int urgent_lines_ahead(tb_axi_txn txn);
    tb_axi_txn other;
    longint    lent;
    int        lines;
    lines          = 0;
    promoted_lines = 0;
    lend_found.delete();
    waited_reads.delete();
    foreach (port_txns[p]) begin
      foreach (port_txns[p][i]) begin
        other = port_txns[p][i];
        if (other == txn || other.write || other.decerr || other.dropped) continue;
        if (other.t_entry < 0 || other.t_entry > txn.t_entry) continue;
        if (other.t_done >= 0 && other.t_done <= txn.t_entry) continue;
        if (other.port == txn.port && other.id == txn.id) begin
          waited_reads.push_back(other);
          continue;
        end
        lent = lend_time(other, 0);
        if (lent < 0 || (txn.t_done >= 0 && lent >= txn.t_done)) continue;
        lines += other.lines();
        waited_reads.push_back(other);
        if (other.t_lent < 0 || (txn.t_done >= 0 && other.t_lent >= txn.t_done))
          promoted_lines += other.lines();
      end
    end
    if (promoted_lines != 0) hit("urgent load counts reads promoted by their line");
    return lines;
  endfunction

  // Newest version of a line that a read may have waited for. A read with
  // checked data names it, and for any other read every write up to its
  // completion, or up to that of the urgent read, may be older.
  function int newest_waited(tb_axi_txn read, bit [29:0] line, longint last);
    int newest;
    if (read.line_newest.exists(line)) return read.line_newest[line];
    if (read.t_done >= 0 && read.t_done < last) last = read.t_done;
    newest = -1;
    foreach (image[line].versions[k]) if (image[line].versions[k].aw_cycle <= last) newest = k;
    return newest;
  endfunction

  // Writes of the lines of the reads in B_old and L_U, up to the newest
  // version that each read waited for, issued on the DFI from the entry of
  // the urgent read up to now. A write still unissued was forwarded from the
  // write queue, so the reads did not wait for it. One line issues its
  // writes in queue order, so the scan stops at the first write issued
  // before the entry. Content placed by the backdoor ends it as well.
  function int queued_writes(tb_axi_txn txn);
    int        newest[bit [29:0]];
    bit [29:0] line;
    int        upto;
    int        count;
    tb_version version;
    foreach (waited_reads[r]) begin
      foreach (waited_reads[r].segments[s]) begin
        line = waited_reads[r].segments[s].line;
        if (!known(line)) continue;
        upto = newest_waited(waited_reads[r], line, txn.t_done);
        if (!newest.exists(line) || upto > newest[line]) newest[line] = upto;
      end
    end

    count = 0;
    foreach (newest[key]) begin
      for (int k = newest[key]; k >= 0; k--) begin
        version = image[key].versions[k];
        if (version.port < 0) break;
        if (version.wr_cycle >= 0 && version.wr_cycle < txn.t_entry) break;
        if (version.wr_cycle >= 0) count++;
      end
    end
    return count;
  endfunction

  // A WR or WRA carries the oldest write of its line not yet issued. One
  // with none left, such as a scrub writeback, is counted and passed over.
  function void note_command(tb_cmd_t cmd, longint cycle);
    tb_daddr_t where;
    tb_version version;
    bit [29:0] line;
    int        bank;
    bank = 16 * (cmd.rank & 1) + 4 * cmd.bg + cmd.ba;
    if (cmd.kind == CmdAct) begin
      open_rows[bank] = cmd.row;
      return;
    end
    if (!is_write(cmd.kind) || !open_rows.exists(bank)) return;

    where.rank = cmd.rank;
    where.bg   = cmd.bg;
    where.ba   = cmd.ba;
    where.row  = open_rows[bank];
    where.col  = cmd.col >> 3;
    line       = map.encode(where);
    if (!unwritten.exists(line)) begin
      writes_unmatched++;
      return;
    end
    version          = unwritten[line].pop_front();
    version.wr_cycle = cycle;
    if (unwritten[line].size() == 0) unwritten.delete(line);
  endfunction

  // The 128-cycle budget holds three older urgent lines. Each further line
  // adds a quarter of tFAW (8.5 nCK) stretched by the write slots that may
  // cut in (43 cycles every 64 cycles of read mode), 3.6 cycles rounded up.
  // The queued writes that the counted reads wait for are charged the same.
  function longint urgent_load_term(tb_axi_txn txn);
    txn.lines_urgent  = urgent_lines_ahead(txn);
    txn.writes_urgent = queued_writes(txn);
    if (txn.writes_urgent != 0) begin
      hit("urgent bound counted queued writes of a waited line");
      urgent_write_reads++;
      urgent_write_lines += txn.writes_urgent;
      if (txn.writes_urgent > urgent_write_most) urgent_write_most = txn.writes_urgent;
    end
    txn.lines_urgent += txn.writes_urgent;
    if (txn.lines_urgent <= urgent_free_lines) return 0;
    hit("urgent bound extended by the urgent load");
    return longint'(urgent_line_cycles) * (txn.lines_urgent - urgent_free_lines);
  endfunction

  // R beats of the other reads of the port between the entry and the last
  // beat of a read, for the error line of a read over its bound
  function int port_beats_between(tb_axi_txn txn);
    int port = txn.port & 3;
    int beats;
    beats = 0;
    foreach (port_txns[port][i]) begin
      if (port_txns[port][i] == txn || port_txns[port][i].write) continue;
      foreach (port_txns[port][i].rcycle[b])
      if (port_txns[port][i].rcycle[b] > txn.t_entry && port_txns[port][i].rcycle[b] < txn.t_done)
        beats++;
    end
    return beats;
  endfunction

  // An urgent read may take 64 cycles more for each ZQCS of its rank and
  // ALERT.window + 34 cycles more than the update time that overlaps it
  function longint urgent_allowance(tb_axi_txn txn);
    tb_daddr_t where;
    longint    extra;
    if (!zq_mark.exists(txn.uid)) return 0;
    where = map.decode(txn.segments[0].line);
    extra = 64 * (zq_seen[where.rank] - zq_mark[txn.uid]) + update_term(txn.t_addr, txn.t_done);
    if (extra > 0) hit("urgent bound extended by ZQCS or update");
    return extra;
  endfunction

  // Cycles that one alert recovery adds to the bound of an urgent read
  function longint alert_recovery_cycles();
    return longint'(2 * alert_window + alert_quiet + ranks - 1 + rp_cycles + mod_cycles +
                    rcd_cycles + faw_cycles * ((alert_window - 1) / 4));
  endfunction

  function void note_alert(longint cycle);
    alert_samples.push_back(cycle);
  endfunction

  // One recovery term for every alert sample from which the read is
  // outstanding within the recovery time
  function longint alert_term(tb_axi_txn txn, bit count = 1'b1);
    longint recovery;
    longint extra;
    recovery = alert_recovery_cycles();
    extra    = 0;
    foreach (alert_samples[a])
      if (alert_samples[a] <= txn.t_done && alert_samples[a] + recovery >= txn.t_entry)
        extra += recovery;
    if (extra > 0 && count) hit("urgent bound extended by an alert recovery");
    return extra;
  endfunction

  // The older reads of the port and ID of an urgent read share its bound,
  // counted from its entry. They complete ahead of it, so all are done here.
  function void check_older_reads(tb_axi_txn txn, longint bound);
    int        port = txn.port & 3;
    tb_axi_txn older;
    longint    counted;
    foreach (port_txns[port][i]) begin
      older = port_txns[port][i];
      if (older == txn || older.write || older.decerr || older.dropped) continue;
      if (older.id != txn.id || older.t_addr >= txn.t_addr || older.t_done < 0) continue;
      if (older.t_done <= txn.t_entry) continue;
      counted = older.t_done - txn.t_entry - (older.stall_done - txn.stall_mark);
      hit("older read held to the urgent bound");
      if (counted > older_worst) older_worst = counted;
      if (counted > bound) begin
        tb_log::error($sformatf(
                      "older read of an urgent ID ended %0d cycles after the urgent entry, bound %0d, %0d older urgent lines: %s, urgent %s",
                      counted,
                      bound,
                      txn.lines_urgent,
                      older.text(),
                      txn.text()
                      ));
        $display(
            "       urgent read: entry %0d, last R %0d, B_old %0d, B_U %0d, B_R %0d, L_U %0d, writes in L_U %0d",
            txn.t_entry, txn.t_done, txn.beats_old, txn.beats_urgent,
            interleave_off[txn.port] ? txn.beats_r_burst : txn.beats_r_line, txn.lines_urgent,
            txn.writes_urgent);
      end
    end
  endfunction

  // ===========================================================================
  // Write side
  // ===========================================================================

  function void on_aw(tb_axi_txn txn);
    tb_version        base;
    tb_version        version;
    bit        [35:0] at;
    bit        [31:0] strobe;
    int               half;

    record(txn);
    note_request(txn);
    note_open(txn);
    if (txn.decerr) return;
    foreach (txn.segments[s]) begin
      base    = newest(txn.segments[s].line);
      version = new();
      if (base != null) begin
        version.data = base.data;
        version.ue   = base.ue;
      end else if (txn.segments[s].strb != '1) begin
        tb_log::error($sformatf("partial write to a line of unknown content: %s", txn.text()));
      end

      for (int beat = txn.segments[s].first; beat <= txn.segments[s].last; beat++) begin
        at     = txn.beat_addr(beat);
        half   = int'(at[5]);
        strobe = txn.wstrb[beat] & txn.lane_mask(beat);
        for (int lane = 0; lane < 32; lane++)
        if (strobe[lane]) version.data[256*half+8*lane+:8] = txn.wdata[beat][8*lane+:8];
      end

      // A partial write over an uncorrectable line is written back poisoned
      if (txn.segments[s].strb == '1) version.ue = '0;
      else if (version.ue != 0) version.ue = '1;

      version.aw_cycle = txn.t_addr;
      version.b_cycle  = -1;
      version.port     = txn.port;
      version.uid      = txn.uid;
      version.txn      = txn;
      if (!image.exists(txn.segments[s].line)) image[txn.segments[s].line] = new();
      image[txn.segments[s].line].versions.push_back(version);
      unwritten[txn.segments[s].line].push_back(version);
      txn.versions.push_back(version);

      if (txn.segments[s].strb != '1) hit("write partial line");
      else hit("write full line");
    end
  endfunction

  // A burst cannot finish before the response ahead of it (B of its port, R
  // of its port and ID). Its bound then runs from that completion with 2n
  // cycles for its own lines, and for a read B_R and B_N as well. Stalls up
  // to that completion are left out, as they are from the latency.
  function longint queued_bound(tb_axi_txn txn, longint bound, longint start, longint extra = 0);
    longint behind;
    if (txn.t_prev < 0) return bound;
    behind = txn.t_prev - start - (txn.stall_prev - txn.stall_mark) + 2 * txn.lines() + extra;
    if (behind > bound) hit("bound extended behind an earlier burst");
    return (behind > bound) ? behind : bound;
  endfunction

  function void on_b(tb_axi_txn txn, longint latency);
    bit [1:0] expected;
    longint bound;
    longint refresh;
    longint update;
    longint regulator;

    expected = txn.decerr ? 2'b11 : 2'b00;
    if (txn.bresp != expected)
      tb_log::error($sformatf("B response %0d, expected %0d: %s", txn.bresp, expected, txn.text()));
    foreach (txn.versions[v]) txn.versions[v].b_cycle = txn.t_done;
    release_owner(txn);
    open_requests.delete(txn.uid);

    refresh   = refresh_term(txn);
    update    = update_term(txn.t_wlast, txn.t_done);
    regulator = regulator_term(txn);
    bound = ((txn.lines() + 31) / 32) * (age_write + 1024) + 2 * txn.lines() + refresh + update +
        regulator;
    bound = queued_bound(txn, bound, (txn.t_wlast > txn.t_addr) ? txn.t_wlast : txn.t_addr);
    if (latency > bound) begin
      tb_log::error(
          $sformatf(
          "write took %0d cycles from last W to B, bound %0d: %s", latency, bound, txn.text()));
      $display("       AW %0d, last W %0d, B %0d, %0d lines, REF %0d, update %0d, regulator %0d, previous B %0d",
               txn.t_addr, txn.t_wlast, txn.t_done, txn.lines(), refresh, update, regulator,
               txn.t_prev);
    end
    if (latency > max_write_latency) max_write_latency = latency;
    if (!txn.decerr && bound - latency < min_write_margin) begin
      min_write_margin     = bound - latency;
      write_margin_latency = latency;
      write_margin_bound   = bound;
    end
    writes_checked++;
    if (txn.decerr) hit("write decerr");
  endfunction

  // ===========================================================================
  // Normal read load
  // ===========================================================================

  function void note_open(tb_axi_txn txn);
    if (txn.decerr) return;
    open_requests[txn.uid] = txn;
    if (!txn.write) txn.lines_open = open_lines(txn);
  endfunction

  // Lines of the requests of every port from their address handshake to
  // their completion, other than the given one. Requests dropped by a reset
  // are forgotten here.
  function int open_lines(tb_axi_txn txn);
    int unsigned gone[$];
    int          lines;
    lines = 0;
    foreach (open_requests[uid]) begin
      if (open_requests[uid].dropped) gone.push_back(uid);
      else if (open_requests[uid] != txn) lines += open_requests[uid].lines();
    end
    foreach (gone[i]) open_requests.delete(gone[i]);
    return lines;
  endfunction

  // The master enters a read in the cycle before its entry, or in its entry
  // cycle after a wait for admission. A read that completed before the
  // limits admitted it is entered late, and it keeps the count of its AR.
  function void note_entry(tb_axi_txn txn);
    longint now = longint'(tb_log::cycle);
    int     at;
    if (txn.decerr) return;
    if (txn.t_entry >= now) txn.lines_open = open_lines(txn);

    while (entered_reads.size() > 0 && (entered_reads[0].dropped ||
           entered_reads[0].t_done >= 0 && now - entered_reads[0].t_done > 100_000))
      void'(entered_reads.pop_front());
    at = entered_reads.size();
    while (at > 0 && entered_reads[at-1].t_entry > txn.t_entry) at--;
    entered_reads.insert(at, txn);
  endfunction

  // L_N: the lines open at the entry, and those of the reads of every port
  // that entered later and were urgent or lent before the read completed.
  // A read that entered in the same cycle may be counted twice, which can
  // only widen the bound.
  function int normal_lines(tb_axi_txn txn);
    tb_axi_txn other;
    longint    lent;
    int        lines;
    int        urgent;
    lines  = txn.lines_open;
    urgent = 0;
    foreach (port_urgent[p]) urgent += port_urgent[p];
    if (urgent == 0) return lines;

    lend_found.delete();
    for (int i = entered_reads.size() - 1; i >= 0; i--) begin
      other = entered_reads[i];
      if (other.t_entry < txn.t_entry) break;
      if (other == txn || other.dropped || other.t_entry >= txn.t_done) continue;
      lent = other.t_lent;
      if (lent < 0 || lent >= txn.t_done) lent = lend_time(other, 0);
      if (lent < 0 || lent >= txn.t_done) continue;
      lines += other.lines();
      hit("normal read bound counts a later urgent or lent read");
    end
    return lines;
  endfunction

  // ===========================================================================
  // Read side
  // ===========================================================================

  function bit beats_match(tb_axi_txn txn, tb_segment_t segment, tb_version version,
                           output string why);
    bit [35:0] at;
    int        half;
    bit        poisoned;
    for (int beat = segment.first; beat <= segment.last; beat++) begin
      at       = txn.beat_addr(beat);
      half     = int'(at[5]);
      poisoned = |version.ue[4*half+:4];
      if (poisoned) begin
        if (txn.rresp[beat] != 2'b10 || txn.ruser[beat] != 1'b1) begin
          why = $sformatf(
              "beat %0d resp %0d user %0d, expected SLVERR with poison",
              beat,
              txn.rresp[beat],
              txn.ruser[beat]
          );
          return 1'b0;
        end
      end else begin
        if (txn.rresp[beat] != 2'b00 || txn.ruser[beat] != 1'b0) begin
          why = $sformatf("beat %0d resp %0d user %0d, expected OKAY", beat, txn.rresp[beat],
                          txn.ruser[beat]);
          return 1'b0;
        end
        if (txn.rdata[beat] != version.data[256*half+:256]) begin
          why = $sformatf("beat %0d data %h, expected %h", beat, txn.rdata[beat],
                          version.data[256*half+:256]);
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Versions around the failing window, and which of them the beats match
  function void dump_history(tb_axi_txn txn, tb_segment_t segment, tb_line_history history, int lo);
    string why;
    $display("       read AR %0d, beats %0d to %0d at %0d to %0d", txn.t_addr, segment.first,
             segment.last, txn.rcycle[segment.first], txn.rcycle[segment.last]);
    for (int k = (lo > 6 ? lo - 6 : 0); k < history.versions.size(); k++) begin
      $display("       version %0d: write #%0d port %0d AW %0d B %0d ue %h %s", k,
               history.versions[k].uid, history.versions[k].port, history.versions[k].aw_cycle,
               history.versions[k].b_cycle, history.versions[k].ue, beats_match(
               txn, segment, history.versions[k], why) ? "matches" : "");
    end
  endfunction

  function void check_segment(tb_axi_txn txn, tb_segment_t segment);
    tb_line_history        history;
    bit             [39:0] key;
    int                    lo;
    int                    hi;
    int                    found;
    int                    newest;
    longint                seen_by;
    string                 why;
    string                 first_why;

    if (!known(segment.line)) begin
      tb_log::error(
          $sformatf(
          "read of a line with no known content, %s: %s", map.text(segment.line), txn.text()));
      return;
    end
    history = image[segment.line];
    seen_by = txn.rcycle[segment.last];

    lo      = 0;
    hi      = -1;
    foreach (history.versions[k]) begin
      if (history.versions[k].b_cycle >= 0 && history.versions[k].b_cycle < txn.t_addr) lo = k;
      if (history.versions[k].aw_cycle <= seen_by) hi = k;
    end
    key = {txn.port[1:0], txn.id, segment.line};
    if (last_seen.exists(key) && last_seen[key] > lo) lo = last_seen[key];

    found = -1;
    for (int k = lo; k <= hi && found < 0; k++) begin
      if (beats_match(txn, segment, history.versions[k], why)) found = k;
      else if (k == hi) first_why = why;
    end

    if (found < 0) begin
      tb_log::error($sformatf(
                    "read returned no permitted version of %s, window %0d to %0d of %0d: %s (%s)",
                    map.text(
                        segment.line
                    ),
                    lo,
                    hi,
                    history.versions.size(),
                    txn.text(),
                    first_why
                    ));
      if (tb_log::errors <= 4) dump_history(txn, segment, history, lo);
      return;
    end
    last_seen[key] = found;

    // Equal beats in several versions leave the order open, so the newest
    // match bounds the writes that the read waited for
    newest = found;
    for (int k = hi; k > found; k--) begin
      if (beats_match(txn, segment, history.versions[k], why)) begin
        newest = k;
        break;
      end
    end
    if (!txn.line_newest.exists(segment.line) || newest > txn.line_newest[segment.line])
      txn.line_newest[segment.line] = newest;

    if (found < history.versions.size() - 1) hit("read saw an older version");
    if (found > 0 && history.versions[found].b_cycle < 0) hit("read saw a write before its B");
    beats_checked += segment.last - segment.first + 1;
  endfunction

  function void on_read_done(tb_axi_txn txn, longint latency);
    longint bound;
    longint counted;
    longint recovery;
    longint refresh;
    longint update;
    longint regulator;
    longint own;
    string  limit;
    int     beats_r;
    bit     urgent_line;

    open_requests.delete(txn.uid);
    if (txn.decerr) begin
      foreach (txn.rresp[beat]) begin
        if (txn.rresp[beat] != 2'b11 || txn.rdata[beat] != '0)
          tb_log::error($sformatf(
                        "beat %0d resp %0d, expected DECERR with zero data: %s",
                        beat,
                        txn.rresp[beat],
                        txn.text()
                        ));
      end
      hit("read decerr");
    end else if (txn.check_data) begin
      foreach (txn.segments[s]) check_segment(txn, txn.segments[s]);
    end

    // Bounds count from the entry into the port tables, not from the handshake
    counted = latency - (txn.t_entry - txn.t_addr);
    beats_r = interleave_off[txn.port] ? txn.beats_r_burst : txn.beats_r_line;
    urgent_line = txn.urgent && txn.lines() == 1 && urgent_checked;
    recovery = urgent_line ? alert_term(txn) : 0;
    if (urgent_line) begin
      bound = urgent_bound + urgent_allowance(txn) + urgent_load_term(txn) + txn.beats_old +
          txn.beats_urgent + beats_r + recovery;
      if (txn.beats_old + txn.beats_urgent + beats_r != 0) hit("urgent bound extended");
      if (promoted_lines != 0) begin
        urgent_promoted_reads++;
        urgent_promoted_lines += promoted_lines;
      end
    end else begin
      txn.lines_normal = normal_lines(txn);
      if (txn.lines_normal != txn.lines_open) hit("normal read bound extended by urgent load");
      bound = ((txn.lines() + normal_buffer_lines - 1) / normal_buffer_lines) * (age_read + 1024) +
          2 * txn.lines() + txn.beats_r_burst + txn.beats_normal +
          normal_line_cycles * txn.lines_normal;
    end
    refresh   = refresh_term(txn);
    regulator = regulator_term(txn);
    update    = urgent_line ? 0 : update_term(txn.t_addr, txn.t_done);
    bound += refresh + regulator + update;
    own = bound;
    if (!urgent_line)
      bound = queued_bound(txn, bound, txn.t_entry, txn.beats_r_burst + txn.beats_normal);
    txn.bound = bound;
    if (urgent_line && older_checked) check_older_reads(txn, bound);
    if (counted > bound) begin
      tb_log::error($sformatf(
                    "read took %0d cycles from entry (AR + %0d) to last R, bound %0d, %0d older urgent lines: %s",
                    counted,
                    txn.t_entry - txn.t_addr,
                    bound,
                    txn.lines_urgent,
                    txn.text()
                    ));
      $display("       first R beat at entry + %0d, %0d R beats of other reads of the port meanwhile",
               txn.rcycle.size() != 0 ? txn.rcycle[0] - txn.t_entry : -1,
               port_beats_between(txn));
      $display("       AR %0d, entry %0d, last R %0d, %0d lines, B_R %0d, B_N %0d, REF %0d, update %0d, regulator %0d, previous of the ID %0d, stalls %0d",
               txn.t_addr, txn.t_entry, txn.t_done, txn.lines(), txn.beats_r_burst,
               txn.beats_normal, refresh, update, regulator, txn.t_prev,
               txn.stall_done - txn.stall_mark);
      if (!urgent_line)
        $display("       L_N %0d, %0d of them open at the entry, own bound %0d", txn.lines_normal,
                 txn.lines_open, own);
      if (urgent_line)
        $display("       B_old %0d, B_U %0d, B_R %0d, L_U %0d, writes in L_U %0d", txn.beats_old,
                 txn.beats_urgent, beats_r, txn.lines_urgent, txn.writes_urgent);
    end
    if (latency > max_read_latency) max_read_latency = latency;
    if (txn.urgent && txn.lines() == 1) begin
      urgent_reads++;
      if (latency > max_urgent_latency) max_urgent_latency = latency;
    end
    if (!urgent_line && !txn.decerr && bound - counted < min_read_margin) begin
      min_read_margin     = bound - counted;
      read_margin_latency = counted;
      read_margin_bound   = bound;
      limit               = (bound > own) ? "behind an older read of its ID" : "own bound";
      read_margin_terms   = $sformatf(
          "%0d lines, B_R %0d, B_N %0d, L_N %0d (%0d open at the entry), REF %0d, update %0d, regulator %0d, own bound %0d, %s",
          txn.lines(),
          txn.beats_r_burst,
          txn.beats_normal,
          txn.lines_normal,
          txn.lines_open,
          refresh,
          update,
          regulator,
          own,
          limit
      );
    end
    if (urgent_line) begin
      if (bound > max_urgent_bound) max_urgent_bound = bound;
      if (bound - counted < min_urgent_margin) min_urgent_margin = bound - counted;
      if (recovery != 0) urgent_alert_reads++;
    end
    reads_checked++;
    zq_mark.delete(txn.uid);
  endfunction

  function void note_burst(tb_axi_txn txn);
    string direction;
    direction = txn.write ? "write" : "read";
    hit($sformatf("%s %s", direction, txn.burst.name()));
    if (txn.size != 5) hit($sformatf("%s narrow", direction));
    if (txn.addr % (1 << txn.size) != 0) hit($sformatf("%s unaligned", direction));
    if (txn.len == 256) hit($sformatf("%s len 256", direction));
    if (txn.burst == BurstWrap) hit($sformatf("%s wrap %0d", direction, txn.len));
    if (txn.lock) hit($sformatf("%s exclusive", direction));
    if (txn.lines() > 1) hit($sformatf("%s several lines", direction));
  endfunction

  function void print_cover();
    foreach (coverage[name]) $display("COVER  %-32s %0d", name, coverage[name]);
  endfunction
endclass
