// =============================================================================
// tb_axi_master.svh : AXI4 master bus-functional model
// =============================================================================

class tb_axi_master;
  virtual tb_axi_if vif;
  int               port;
  tb_rng            rng;
  tb_ref_model      model;

  // Knobs, percent per cycle
  int               gap_ar             = 10;
  int               gap_aw             = 10;
  int               gap_w              = 10;
  int               ready_r            = 80;
  int               ready_b            = 80;
  int               aw_late            = 20;

  // Queues
  tb_axi_txn        ar_queue      [$];
  tb_axi_txn        aw_queue      [$];
  tb_axi_txn        w_queue       [$];
  tb_axi_txn        read_queue    [$];
  tb_axi_txn        write_queue   [$];
  int               w_beat;

  // Read return, paused bursts with the last one paused at the back
  tb_axi_txn        r_holder;
  tb_axi_txn        r_paused      [$];
  tb_axi_txn        admit_queue   [$];

  // Read limits of the port, urgent and normal class
  int               urgent_bursts      = 32;
  int               normal_bursts      = 28;
  int               urgent_ids         = 8;
  int               normal_ids         = 7;

  // AR refused while no read waits for the limits
  bit               ar_live;
  longint           ar_due;
  longint           ar_late_first      = -1;
  longint           ar_late_last;
  string            ar_late_state;
  longint           ar_late_max;
  int               ar_late_count;

  // Driven values
  bit               ar_valid;
  bit               aw_valid;
  bit               w_valid;
  bit               r_ready;
  bit               b_ready;

  // Slave checks
  opd_axi_rsp_t     last_rsp;
  bit               r_waiting;
  bit               b_waiting;
  bit               in_reset;
  bit               frozen;
  longint           first_ready        = -1;
  longint           r_stalls;
  longint           b_stalls;

  // Write load, in cycles
  longint           aw_offered;
  longint           aw_refused;
  longint           w_offered;
  longint           w_refused;

  int unsigned      reads_open;
  int unsigned      writes_open;
  int unsigned      w_first;

  function new(virtual tb_axi_if vif, int port, bit [63:0] seed, tb_ref_model model);
    this.vif   = vif;
    this.port  = port;
    this.model = model;
    rng        = new(seed ^ (64'(port + 1) << 40));
  endfunction

  function void set_pace(int gap, int ready);
    gap_ar  = gap;
    gap_aw  = gap;
    gap_w   = gap;
    ready_r = ready;
    ready_b = ready;
  endfunction

  function void clear_load();
    aw_offered = 0;
    aw_refused = 0;
    w_offered  = 0;
    w_refused  = 0;
  endfunction

  function int outstanding();
    return reads_open + writes_open;
  endfunction

  // Reads from AR to the last R beat and writes from AW to B
  function int accepted();
    return read_queue.size() + write_queue.size();
  endfunction

  function bit idle();
    return outstanding() == 0;
  endfunction

  // ===========================================================================
  // Submission
  // ===========================================================================

  function void submit(tb_axi_txn txn);
    txn.port     = port;
    txn.t_submit = longint'(tb_log::cycle);
    model.on_submit(txn);
    model.note_burst(txn);
    if (txn.write) begin
      if (rng.chance(aw_late)) txn.aw_hold = rng.range(1, 12);
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
      writes_open++;
    end else begin
      ar_queue.push_back(txn);
      reads_open++;
    end
  endfunction

  // ===========================================================================
  // Drive, called at the falling edge
  // ===========================================================================

  function opd_axi_ax_t drive_ax(tb_axi_txn txn);
    opd_axi_ax_t ax;
    ax        = '0;
    ax.id     = txn.id;
    ax.addr   = txn.addr;
    ax.len    = 8'(txn.len - 1);
    ax.size   = txn.size;
    ax.burst  = opd_axi_burst_e'(txn.burst);
    ax.lock   = txn.lock;
    ax.qos    = txn.qos;
    ax.cache  = 4'(rng.below(16));
    ax.prot   = 3'(rng.below(8));
    ax.region = 4'(rng.below(16));
    return ax;
  endfunction

  function void drive();
    opd_axi_req_t req;
    req = vif.req;

    // An abandoned master holds what it drives until reset
    if (frozen && vif.rst_ni) return;

    if (!vif.rst_ni) begin
      vif.req = '0;
      return;
    end

    if (!ar_valid && ar_queue.size() != 0 && !rng.chance(gap_ar)) begin
      ar_valid = 1'b1;
      req.ar   = drive_ax(ar_queue[0]);
    end

    if (!aw_valid && aw_queue.size() != 0 && !rng.chance(gap_aw)) begin
      if (aw_queue[0].aw_hold > 0) begin
        aw_queue[0].aw_hold--;
      end else begin
        aw_valid = 1'b1;
        req.aw   = drive_ax(aw_queue[0]);
      end
    end

    if (!w_valid && w_queue.size() != 0 && !rng.chance(gap_w)) begin
      w_valid    = 1'b1;
      req.w.data = w_queue[0].wdata[w_beat];
      req.w.strb = w_queue[0].wstrb[w_beat];
      req.w.last = (w_beat == w_queue[0].len - 1);
    end

    r_ready      = rng.chance(ready_r);
    b_ready      = rng.chance(ready_b);
    req.ar_valid = ar_valid;
    req.aw_valid = aw_valid;
    req.w_valid  = w_valid;
    req.r_ready  = r_ready;
    req.b_ready  = b_ready;
    vif.req      = req;
  endfunction

  // ===========================================================================
  // Sample, called once the inputs have settled
  // ===========================================================================

  function void drop_all();
    foreach (ar_queue[i]) ar_queue[i].dropped = 1'b1;
    foreach (w_queue[i]) w_queue[i].dropped = 1'b1;
    foreach (read_queue[i]) read_queue[i].dropped = 1'b1;
    foreach (write_queue[i]) write_queue[i].dropped = 1'b1;
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    read_queue.delete();
    write_queue.delete();
    ar_valid    = 1'b0;
    aw_valid    = 1'b0;
    w_valid     = 1'b0;
    w_beat      = 0;
    r_holder    = null;
    r_paused.delete();
    admit_queue.delete();
    reads_open  = 0;
    writes_open = 0;
    r_waiting   = 1'b0;
    b_waiting   = 1'b0;
  endfunction

  // Stop tracking every transfer but keep each asserted VALID and its payload,
  // because a stopped controller never takes them and AXI forbids a VALID to
  // fall before its handshake. Reset releases the master.
  function void abandon();
    end_ar_late();
    drop_all();
    frozen = 1'b1;
  endfunction

  function void check_quiet(opd_axi_rsp_t rsp, string when);
    if (rsp.ar_ready || rsp.aw_ready || rsp.w_ready || rsp.r_valid || rsp.b_valid)
      tb_log::error($sformatf("port %0d: ready or valid high %s", port, when));
  endfunction

  // ===========================================================================
  // Per-ID read tracking
  // ===========================================================================

  // A burst counts as urgent while its ID has an outstanding urgent read
  function bit id_urgent(bit [7:0] id);
    foreach (read_queue[i]) if (read_queue[i].id == id && read_queue[i].urgent) return 1'b1;
    return 1'b0;
  endfunction

  function bit admits(tb_axi_txn txn);
    int bursts;
    bit held   [bit [7:0]];
    bit normal [bit [7:0]];
    bursts = 0;
    foreach (read_queue[i]) begin
      if (read_queue[i] == txn || read_queue[i].t_entry < 0) continue;
      bursts++;
      held[read_queue[i].id] = 1'b1;
      if (!read_queue[i].urgent) normal[read_queue[i].id] = 1'b1;
    end
    if (txn.urgent)
      return bursts < urgent_bursts && (held.exists(txn.id) || held.num() < urgent_ids);
    return bursts < normal_bursts && (held.exists(txn.id) || held.num() < normal_ids) &&
        (normal.exists(txn.id) || normal.num() < normal_ids);
  endfunction

  function string read_use();
    int bursts;
    bit held   [bit [7:0]];
    bit normal [bit [7:0]];
    bursts = 0;
    foreach (read_queue[i]) begin
      if (read_queue[i].t_entry < 0) continue;
      bursts++;
      held[read_queue[i].id] = 1'b1;
      if (!read_queue[i].urgent) normal[read_queue[i].id] = 1'b1;
    end
    return $sformatf("%0d bursts, %0d IDs, %0d normal IDs in use", bursts, held.num(),
                     normal.num());
  endfunction

  // A refusal ends at the handshake, or when AR falls or a read waits again
  function void end_ar_late();
    longint length;
    if (ar_late_first < 0) return;
    length = ar_late_last - ar_late_first + 1;
    if (length > ar_late_max) ar_late_max = length;
    ar_late_count++;
    tb_log::error($sformatf(
                  "port %0d: ARREADY low for %0d cycles from cycle %0d with no read waiting for the read limits (%s)",
                  port,
                  length,
                  ar_late_first,
                  ar_late_state
                  ));
    ar_late_first = -1;
  endfunction

  // ARREADY may be low only while a read waits for the limits. The design
  // frees a burst before its last beat is seen on R, so the counts here are
  // never below those of the design and the check is never early.
  function void check_ar_ready(bit offered, bit ready, longint now);
    bit late;
    late = ar_live && offered && !ready && admit_queue.size() == 0 && now >= ar_due;
    if (!late) begin
      end_ar_late();
      return;
    end
    if (ar_late_first < 0) begin
      ar_late_first = now;
      ar_late_state = {read_use(), ", AR ", ar_queue[0].text()};
    end
    ar_late_last = now;
  endfunction

  function void note_r_wait(tb_axi_txn txn, tb_axi_txn other);
    if (other == null || other.id == txn.id || id_urgent(other.id)) return;
    if (other.line_beats() > txn.beats_r_line) txn.beats_r_line = other.line_beats();
    if (other.len - other.rdata.size() > txn.beats_r_burst)
      txn.beats_r_burst = other.len - other.rdata.size();
  endfunction

  // An urgent read returns after the older reads of its ID, so a REF to
  // their ranks holds it as well
  function void note_old_ranks(tb_axi_txn txn);
    bit ranks[2];
    foreach (read_queue[i]) begin
      if (read_queue[i].id != txn.id) continue;
      model.request_ranks(read_queue[i], ranks);
      for (int r = 0; r < 2; r++) txn.old_ranks[r] |= ranks[r];
    end
  endfunction

  // Bound terms are taken when the burst enters the port tables
  function void enter(tb_axi_txn txn, longint now);
    tb_axi_txn other;
    txn.t_entry = now;
    model.note_entry(txn);
    foreach (read_queue[i]) begin
      other = read_queue[i];
      if (other == txn || other.t_entry < 0) continue;
      if (other.id == txn.id) begin
        txn.beats_old += other.len;
      end else if (id_urgent(other.id)) begin
        txn.beats_urgent += other.len;
      end else begin
        txn.beats_normal += other.len;
      end
    end
    note_r_wait(txn, r_holder);
    foreach (r_paused[k]) note_r_wait(txn, r_paused[k]);
  endfunction

  // A normal burst that takes R may delay every read of another ID still waiting
  function void start_burst(tb_axi_txn txn);
    r_holder = txn;
    foreach (read_queue[i])
    if (read_queue[i].t_entry >= 0 && read_queue[i].rdata.size() == 0)
      note_r_wait(read_queue[i], txn);
  endfunction

  function bit may_interleave(tb_axi_txn txn, tb_axi_txn paused);
    return !model.interleave_off[port] && txn.rdata.size() == 0 && id_urgent(txn.id) &&
        paused.id != txn.id && paused.starts_line(paused.rdata.size());
  endfunction

  // Beats of one burst stay together, except that an urgent burst may take R
  // at a line boundary of a burst of another ID, which resumes afterwards.
  // A burst that has taken R this way can itself be passed, and the paused
  // bursts resume last paused first.
  function void check_r_order(tb_axi_txn txn);
    tb_axi_txn paused;
    if (txn == r_holder) return;

    if (r_holder == null && r_paused.size() == 0) begin
      start_burst(txn);
      return;
    end
    if (r_holder == null && txn == r_paused[$]) begin
      r_holder = r_paused.pop_back();
      return;
    end

    paused = (r_holder != null) ? r_holder : r_paused[$];
    if (may_interleave(txn, paused)) begin
      model.hit("urgent burst interleaved on R");
      if (r_holder != null) r_paused.push_back(r_holder);
      if (r_paused.size() > 1) model.hit("urgent burst passed a burst that had passed another");
      start_burst(txn);
      return;
    end

    tb_log::error($sformatf("port %0d: R beat %0d of %s while %s holds R at beat %0d", port,
                            txn.rdata.size(), txn.text(), paused.text(), paused.rdata.size()));
    r_paused.delete();
    r_holder = txn;
  endfunction

  function void finish_read(int index, longint now);
    tb_axi_txn txn;
    tb_axi_txn admitted;
    bit        found;
    int        waiting[$];
    txn        = read_queue[index];
    txn.t_done     = now;
    txn.done       = 1'b1;
    txn.stall_done = r_stalls;
    read_queue.delete(index);
    if (r_holder == txn) r_holder = null;
    if (index != 0) model.hit("read passed an older read of another ID");

    found = 1'b0;
    foreach (read_queue[i]) begin
      if (!found && read_queue[i].id == txn.id) begin
        read_queue[i].t_prev     = now;
        read_queue[i].stall_prev = r_stalls;
        found                    = 1'b1;
      end
    end
    reads_open--;

    // Admitted earlier than the limits allow, so its bound starts at the handshake
    if (txn.t_entry < 0) begin
      waiting = admit_queue.find_first_index (item) with (item == txn);
      if (waiting.size() != 0) admit_queue.delete(waiting[0]);
      enter(txn, txn.t_addr + 1);
      ar_due = now;
      model.hit("read completed before the limits admitted it");
    end
    model.on_read_done(txn, now - txn.t_addr - (r_stalls - txn.stall_mark));

    // Stalls while a read waits for admission fall before its bound starts
    while (admit_queue.size() != 0 && admits(admit_queue[0])) begin
      admitted            = admit_queue.pop_front();
      admitted.stall_mark = r_stalls;
      enter(admitted, now);
      ar_due = now;
    end
  endfunction

  function void sample ();
    opd_axi_rsp_t rsp;
    longint       now;
    tb_axi_txn    txn;
    int           index;
    int           beat;
    bit           ar_offered;

    rsp = vif.rsp;
    now = longint'(tb_log::cycle);

    if (!vif.rst_ni) begin
      check_quiet(rsp, "in reset");
      if (!in_reset) begin
        end_ar_late();
        drop_all();
      end
      in_reset = 1'b1;
      frozen   = 1'b0;
      ar_live  = 1'b0;
      ar_due   = 0;
      return;
    end
    if (frozen) return;
    if (in_reset) begin
      in_reset      = 1'b0;
      first_ready   = -1;
      check_quiet(rsp, "in the cycle after reset");
    end
    if (first_ready < 0 && (rsp.ar_ready || rsp.aw_ready || rsp.w_ready)) first_ready = now;
    ar_offered = ar_valid;

    // Stable responses while stalled
    if (r_waiting && (!rsp.r_valid || rsp.r != last_rsp.r))
      tb_log::error($sformatf("port %0d: R changed before its handshake", port));
    if (b_waiting && (!rsp.b_valid || rsp.b != last_rsp.b))
      tb_log::error($sformatf("port %0d: B changed before its handshake", port));

    // AR
    if (ar_valid && rsp.ar_ready) begin
      txn            = ar_queue.pop_front();
      txn.t_addr     = now;
      txn.stall_mark = r_stalls;
      txn.ref_mark   = tb_log::refreshes;
      txn.ref_marks  = model.ref_count;
      if (txn.urgent) note_old_ranks(txn);
      read_queue.push_back(txn);
      model.on_ar(txn);
      txn.ref_running = model.refresh_running(txn, now);
      if (admit_queue.size() == 0 && admits(txn)) begin
        enter(txn, now + 1);
        ar_due = now + 1;
      end else begin
        admit_queue.push_back(txn);
        model.hit("read waited for admission");
      end
      ar_valid = 1'b0;
      tb_log::note_progress();
    end

    // Write load
    if (aw_valid) aw_offered++;
    if (aw_valid && !rsp.aw_ready) aw_refused++;
    if (w_valid) w_offered++;
    if (w_valid && !rsp.w_ready) w_refused++;

    // AW
    if (aw_valid && rsp.aw_ready) begin
      txn        = aw_queue.pop_front();
      txn.t_addr = now;
      if (txn.t_wlast >= 0 || w_beat > 0 && w_queue.size() != 0 && w_queue[0] == txn) w_first++;
      write_queue.push_back(txn);
      model.on_aw(txn);
      aw_valid = 1'b0;
      tb_log::note_progress();
    end

    // W
    if (w_valid && rsp.w_ready) begin
      txn = w_queue[0];
      w_beat++;
      w_valid = 1'b0;
      if (w_beat == txn.len) begin
        txn.t_wlast    = now;
        txn.stall_mark = b_stalls;
        txn.ref_mark   = tb_log::refreshes;
        txn.ref_marks  = model.ref_count;
        txn.ref_running = model.refresh_running(txn, now);
        void'(w_queue.pop_front());
        w_beat = 0;
      end
      tb_log::note_progress();
    end

    // R
    if (rsp.r_valid && r_ready) begin
      index = -1;
      foreach (read_queue[i]) if (index < 0 && read_queue[i].id == rsp.r.id) index = i;
      if (index < 0) begin
        tb_log::error($sformatf("port %0d: R beat with ID %0h and no read of it outstanding", port,
                                rsp.r.id));
      end else begin
        txn = read_queue[index];
        check_r_order(txn);
        beat = txn.rdata.size();
        if (rsp.r.last != (beat == txn.len - 1))
          tb_log::error($sformatf(
                        "port %0d: RLAST %0d on beat %0d of %0d: %s",
                        port,
                        rsp.r.last,
                        beat,
                        txn.len,
                        txn.text()
                        ));
        txn.rdata.push_back(rsp.r.data);
        txn.rresp.push_back(rsp.r.resp);
        txn.ruser.push_back(rsp.r.user);
        txn.rcycle.push_back(now);
        if (beat == txn.len - 1 || rsp.r.last) begin
          while (txn.rdata.size() < txn.len) begin
            txn.rdata.push_back('0);
            txn.rresp.push_back(2'b01);
            txn.ruser.push_back(1'b0);
            txn.rcycle.push_back(now);
          end
          finish_read(index, now);
        end
      end
      tb_log::note_progress();
    end
    // Read bounds leave out every cycle with RREADY low, also with no beat waiting
    r_waiting = rsp.r_valid && !r_ready;
    if (!r_ready) r_stalls++;

    // B
    if (rsp.b_valid && b_ready) begin
      if (write_queue.size() == 0) begin
        tb_log::error($sformatf("port %0d: B with no write outstanding", port));
      end else begin
        txn = write_queue[0];
        if (txn.t_wlast < 0)
          tb_log::error($sformatf("port %0d: B before the last W beat: %s", port, txn.text()));
        if (rsp.b.id != txn.id)
          tb_log::error($sformatf(
                        "port %0d: B id %0h, expected %0h: %s", port, rsp.b.id, txn.id, txn.text()
                        ));
        txn.bresp  = rsp.b.resp;
        txn.t_done = now;
        txn.done   = 1'b1;
        void'(write_queue.pop_front());
        if (write_queue.size() != 0) begin
          write_queue[0].t_prev     = now;
          write_queue[0].stall_prev = b_stalls;
        end
        writes_open--;
        model.on_b(txn,
                   now - (txn.t_wlast > txn.t_addr ? txn.t_wlast : txn.t_addr) -
                   (b_stalls - txn.stall_mark));
      end
      tb_log::note_progress();
    end
    b_waiting = rsp.b_valid && !b_ready;
    if (b_waiting) b_stalls++;

    check_ar_ready(ar_offered, rsp.ar_ready, now);
    if (rsp.ar_ready) ar_live = 1'b1;
    last_rsp = rsp;
  endfunction
endclass
