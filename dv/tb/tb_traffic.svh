// =============================================================================
// tb_traffic.svh : random AXI burst generator
// =============================================================================

class tb_traffic;
  tb_rng              rng;
  tb_ref_model        model;
  bit          [29:0] pages        [$];

  // Knobs, percent unless noted
  int                 write_pct         = 40;
  int                 full_pct          = 40;
  int                 partial_pct       = 30;
  int                 narrow_pct        = 20;
  int                 wrap_pct          = 15;
  int                 fixed_pct         = 10;
  int                 unaligned_pct     = 30;
  int                 decerr_pct        = 2;
  int                 long_pct          = 3;
  int                 lock_pct          = 3;
  int                 max_beats         = 16;
  int                 id_count          = 8;

  function new(bit [63:0] seed, tb_ref_model model);
    rng        = new(seed);
    this.model = model;
  endfunction

  // Pool of whole 4 KB pages, named by their first line
  function void add_page(bit [29:0] first_line);
    pages.push_back(first_line & ~30'h3F);
  endfunction

  function bit [29:0] random_page();
    longint unsigned capacity;
    longint unsigned span;
    capacity = model.map.capacity_lines();
    if (rng.chance(decerr_pct) && capacity < (64'd1 << 30)) begin
      span = (64'd1 << 30) - capacity;
      return 30'((capacity + (longint'(rng.next()) & 64'h7FFF_FFFF_FFFF_FFFF) % span) & ~64'h3F);
    end
    return pages[rng.below(pages.size())];
  endfunction

  function void fill_data(tb_axi_txn txn, bit all_strobes);
    bit [31:0] strobe;
    txn.wdata.delete();
    txn.wstrb.delete();
    for (int beat = 0; beat < txn.len; beat++) begin
      txn.wdata.push_back(rng.bits256());
      strobe = txn.lane_mask(beat);
      if (!all_strobes) strobe &= 32'(rng.next());
      txn.wstrb.push_back(strobe);
    end
  endfunction

  function tb_axi_txn shape(int port, bit write);
    tb_axi_txn        txn;
    bit        [29:0] page;
    int               offset;
    int               nb;
    int               limit;
    int               pick;

    txn       = new();
    txn.port  = port;
    txn.write = write;
    txn.id    = 8'(rng.below(id_count));
    txn.qos   = 4'(rng.below(16));
    txn.lock  = rng.chance(lock_pct);
    page      = random_page();

    // Whole lines, so a write needs no read-modify-write
    if (rng.chance(full_pct)) begin
      txn.burst = BurstIncr;
      txn.size  = 3'd5;
      txn.len   = 2 * rng.range(1, max_beats / 2 > 0 ? max_beats / 2 : 1);
      offset    = 64 * rng.range(0, 63);
      if (offset + 32 * txn.len > 4096) txn.len = (4096 - offset) / 32;
      txn.addr = {page, 6'h0} + 36'(offset);
      if (write) fill_data(txn, 1'b1);
      return txn;
    end

    txn.size = rng.chance(narrow_pct) ? 3'(rng.below(5)) : 3'd5;
    nb       = 1 << txn.size;
    pick     = rng.below(100);
    if (pick < wrap_pct) begin
      txn.burst = BurstWrap;
      txn.len   = 2 << rng.below(4);
      offset    = rng.range(0, 4095) & ~(nb - 1);
    end else if (pick < wrap_pct + fixed_pct) begin
      txn.burst = BurstFixed;
      txn.len   = rng.range(1, max_beats);
      offset    = rng.range(0, 4095);
      if (!rng.chance(unaligned_pct)) offset &= ~(nb - 1);
      if ((offset & ~(nb - 1)) + nb > 4096) offset = 4096 - nb;
    end else begin
      txn.burst = BurstIncr;
      txn.len   = rng.chance(long_pct) ? rng.range(max_beats, 256) : rng.range(1, max_beats);
      offset    = rng.range(0, 4095);
      if (!rng.chance(unaligned_pct)) offset &= ~(nb - 1);
      limit = (4096 - (offset & ~(nb - 1))) / nb;
      if (txn.len > limit) txn.len = limit;
    end
    txn.addr = {page, 6'h0} + 36'(offset);
    if (write) fill_data(txn, !rng.chance(partial_pct));
    return txn;
  endfunction

  // Null when no legal burst was found in a few tries
  function tb_axi_txn make(int port, int force_write = -1);
    tb_axi_txn txn;
    bit        write;
    for (int attempt = 0; attempt < 8; attempt++) begin
      write = (force_write < 0) ? rng.chance(write_pct) : bit'(force_write);
      txn   = shape(port, write);
      txn.build_segments();
      txn.decerr = !model.map.in_range(txn.addr);
      if (!write) return txn;
      if (!model.write_blocked(txn)) return txn;
      foreach (txn.segments[s]) begin
        if (model.owners.exists(
                txn.segments[s].line
            ) && model.owners[txn.segments[s].line].port == port)
          txn.id = model.owners[txn.segments[s].line].id;
      end
      if (!model.write_blocked(txn)) return txn;
    end
    return null;
  endfunction
endclass
