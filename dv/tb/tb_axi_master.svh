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
  int               r_beat;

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
  longint           first_ready        = -1;
  longint           r_stalls;
  longint           b_stalls;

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

  function int outstanding();
    return reads_open + writes_open;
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
    r_beat      = 0;
    reads_open  = 0;
    writes_open = 0;
    r_waiting   = 1'b0;
    b_waiting   = 1'b0;
  endfunction

  function void check_quiet(opd_axi_rsp_t rsp, string when);
    if (rsp.ar_ready || rsp.aw_ready || rsp.w_ready || rsp.r_valid || rsp.b_valid)
      tb_log::error($sformatf("port %0d: ready or valid high %s", port, when));
  endfunction

  function void sample ();
    opd_axi_rsp_t rsp;
    longint       now;
    tb_axi_txn    txn;

    rsp = vif.rsp;
    now = longint'(tb_log::cycle);

    if (!vif.rst_ni) begin
      check_quiet(rsp, "in reset");
      if (!in_reset) drop_all();
      in_reset = 1'b1;
      return;
    end
    if (in_reset) begin
      in_reset      = 1'b0;
      first_ready   = -1;
      check_quiet(rsp, "in the cycle after reset");
    end
    if (first_ready < 0 && (rsp.ar_ready || rsp.aw_ready || rsp.w_ready)) first_ready = now;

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
      read_queue.push_back(txn);
      model.on_ar(txn);
      ar_valid = 1'b0;
      tb_log::note_progress();
    end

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
        void'(w_queue.pop_front());
        w_beat = 0;
      end
      tb_log::note_progress();
    end

    // R
    if (rsp.r_valid && r_ready) begin
      if (read_queue.size() == 0) begin
        tb_log::error($sformatf("port %0d: R beat with no read outstanding", port));
      end else begin
        txn = read_queue[0];
        if (rsp.r.id != txn.id)
          tb_log::error($sformatf(
                        "port %0d: R id %0h, expected %0h: %s", port, rsp.r.id, txn.id, txn.text()
                        ));
        if (rsp.r.last != (r_beat == txn.len - 1))
          tb_log::error($sformatf(
                        "port %0d: RLAST %0d on beat %0d of %0d: %s",
                        port,
                        rsp.r.last,
                        r_beat,
                        txn.len,
                        txn.text()
                        ));
        txn.rdata.push_back(rsp.r.data);
        txn.rresp.push_back(rsp.r.resp);
        txn.ruser.push_back(rsp.r.user);
        txn.rcycle.push_back(now);
        r_beat++;
        if (r_beat == txn.len || rsp.r.last) begin
          while (txn.rdata.size() < txn.len) begin
            txn.rdata.push_back('0);
            txn.rresp.push_back(2'b01);
            txn.ruser.push_back(1'b0);
            txn.rcycle.push_back(now);
          end
          txn.t_done = now;
          txn.done   = 1'b1;
          void'(read_queue.pop_front());
          if (read_queue.size() != 0) read_queue[0].t_prev = now;
          r_beat = 0;
          reads_open--;
          model.on_read_done(txn, now - txn.t_addr - (r_stalls - txn.stall_mark));
        end
      end
      tb_log::note_progress();
    end
    r_waiting = rsp.r_valid && !r_ready;
    if (r_waiting) r_stalls++;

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
        if (write_queue.size() != 0) write_queue[0].t_prev = now;
        writes_open--;
        model.on_b(txn,
                   now - (txn.t_wlast > txn.t_addr ? txn.t_wlast : txn.t_addr) -
                   (b_stalls - txn.stall_mark));
      end
      tb_log::note_progress();
    end
    b_waiting = rsp.b_valid && !b_ready;
    if (b_waiting) b_stalls++;

    last_rsp = rsp;
  endfunction
endclass
