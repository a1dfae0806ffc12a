// =============================================================================
// tb_ideal_sched.svh : ideal look-ahead scheduler for the bandwidth target
// =============================================================================

class tb_ideal_sched;
  localparam int Window = 128;
  localparam longint Never = -(64'sd1 << 40);

  tb_dram_cfg_t cfg;
  int           wl;
  int           rl;
  int           wr_en;
  int           rd_en;

  // Bank state, index {rank, bg, ba}
  bit           open               [32];
  int           row                [32];
  longint       t_act              [32];
  longint       t_pre              [32];
  longint       t_rd               [32];
  longint       t_wr               [32];

  // Bank group state, index {rank, bg}
  longint       t_act_bg           [ 8];
  longint       t_rd_bg            [ 8];
  longint       t_wr_bg            [ 8];

  // Rank state
  longint       t_act_rank         [ 2];
  longint       t_rd_rank          [ 2];
  longint       t_wr_rank          [ 2];
  longint       faw                [ 2] [$];

  bit           data_busy[longint];
  longint       first_data;
  longint       last_data;
  longint       data_cycles;

  function new(tb_dram_cfg_t cfg);
    this.cfg = cfg;
    wl       = write_latency(cfg);
    rl       = read_latency(cfg);
    wr_en    = 1 + (cfg.wr_phase + cfg.phy_wrlat) / 4;
    rd_en    = 1 + (cfg.rd_phase + cfg.rddata_en) / 4;
  endfunction

  function int bank(tb_daddr_t where);
    return where.rank * 16 + where.bg * 4 + where.ba;
  endfunction

  function int group(tb_daddr_t where);
    return where.rank * 4 + where.bg;
  endfunction

  function bit can_act(tb_daddr_t where, longint t);
    int b;
    int r;
    b = bank(where);
    r = where.rank;
    if (open[b]) return 1'b0;
    if (t < t_pre[b] + cfg.rp || t < t_act[b] + cfg.rc) return 1'b0;
    if (t < t_act_rank[r] + cfg.rrd_s || t < t_act_bg[group(where)] + cfg.rrd_l) return 1'b0;
    if (faw[r].size() == 4 && t < faw[r][0] + cfg.faw) return 1'b0;
    return 1'b1;
  endfunction

  function bit can_pre(int b, longint t);
    if (!open[b]) return 1'b0;
    if (t < t_act[b] + cfg.ras) return 1'b0;
    if (t < t_rd[b] + cfg.al + cfg.rtp) return 1'b0;
    if (t < t_wr[b] + wl + 4 + cfg.wr) return 1'b0;
    return 1'b1;
  endfunction

  function bit can_cas(tb_trace_t request, longint t, longint cycle);
    int b;
    int g;
    int r;
    int other;
    b     = bank(request.where);
    g     = group(request.where);
    r     = request.where.rank;
    other = 1 - r;
    if (!open[b] || row[b] != request.where.row) return 1'b0;
    if (t < t_act[b] + cfg.rcd - cfg.al) return 1'b0;
    if (t < t_rd_rank[r] + cfg.ccd_s || t < t_wr_rank[r] + cfg.ccd_s) return 1'b0;
    if (t < t_rd_bg[g] + cfg.ccd_l || t < t_wr_bg[g] + cfg.ccd_l) return 1'b0;
    if (request.write) begin
      if (t < t_rd_rank[0] + cfg.rtw || t < t_rd_rank[1] + cfg.rtw) return 1'b0;
      if (t < t_wr_rank[other] + cfg.wtw_rank) return 1'b0;
      if (data_busy.exists(cycle + wr_en)) return 1'b0;
    end else begin
      if (t < t_wr_rank[r] + wl + 4 + cfg.wtr_s) return 1'b0;
      if (t < t_wr_bg[g] + wl + 4 + cfg.wtr_l) return 1'b0;
      if (t < t_rd_rank[other] + cfg.rtr_rank) return 1'b0;
      if (t < t_wr_rank[other] + cfg.wtr_rank) return 1'b0;
      if (data_busy.exists(cycle + rd_en)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Occupancy of the data bus over the trace, in percent
  function real run(tb_trace_t trace[$]);
    int     pending[ $];
    int     window;
    longint cycle;
    longint t;
    longint data;
    bit     done;
    bit     has_hit[32];
    int     b;
    int     g;
    int     r;

    foreach (open[i]) begin
      open[i]  = 1'b0;
      t_act[i] = Never;
      t_pre[i] = Never;
      t_rd[i]  = Never;
      t_wr[i]  = Never;
    end
    foreach (t_act_bg[i]) begin
      t_act_bg[i] = Never;
      t_rd_bg[i]  = Never;
      t_wr_bg[i]  = Never;
    end
    foreach (t_act_rank[i]) begin
      t_act_rank[i] = Never;
      t_rd_rank[i]  = Never;
      t_wr_rank[i]  = Never;
      faw[i].delete();
    end
    data_busy.delete();
    first_data  = -1;
    last_data   = -1;
    data_cycles = 0;

    foreach (trace[i]) pending.push_back(i);
    cycle = 0;
    while (pending.size() != 0) begin
      window = (pending.size() < Window) ? pending.size() : Window;

      // CAS, oldest ready row hit
      done   = 1'b0;
      for (int i = 0; i < window && !done; i++) begin
        tb_trace_t request;
        request = trace[pending[i]];
        t       = 4 * cycle + (request.write ? cfg.wr_phase : cfg.rd_phase);
        if (can_cas(request, t, cycle)) begin
          b = bank(request.where);
          g = group(request.where);
          r = request.where.rank;
          if (request.write) begin
            t_wr[b]      = t;
            t_wr_bg[g]   = t;
            t_wr_rank[r] = t;
            data         = cycle + wr_en;
          end else begin
            t_rd[b]      = t;
            t_rd_bg[g]   = t;
            t_rd_rank[r] = t;
            data         = cycle + rd_en;
          end
          data_busy[data] = 1'b1;
          data_cycles++;
          if (first_data < 0 || data < first_data) first_data = data;
          if (data > last_data) last_data = data;
          pending.delete(i);
          window--;
          done = 1'b1;
        end
      end

      // ACT for the oldest request whose bank is closed
      done = 1'b0;
      t    = 4 * cycle + cfg.act_phase;
      for (int i = 0; i < window && !done; i++) begin
        tb_trace_t request;
        request = trace[pending[i]];
        if (can_act(request.where, t)) begin
          b                              = bank(request.where);
          open[b]                        = 1'b1;
          row[b]                         = request.where.row;
          t_act[b]                       = t;
          t_act_bg[group(request.where)] = t;
          t_act_rank[request.where.rank] = t;
          faw[request.where.rank].push_back(t);
          if (faw[request.where.rank].size() > 4) void'(faw[request.where.rank].pop_front());
          done = 1'b1;
        end
      end

      // PRE for the oldest miss whose row has no hit in the window
      foreach (has_hit[k]) has_hit[k] = 1'b0;
      for (int i = 0; i < window; i++) begin
        b = bank(trace[pending[i]].where);
        if (open[b] && row[b] == trace[pending[i]].where.row) has_hit[b] = 1'b1;
      end
      done = 1'b0;
      t    = 4 * cycle + cfg.pre_phase;
      for (int i = 0; i < window && !done; i++) begin
        tb_trace_t request;
        request = trace[pending[i]];
        b       = bank(request.where);
        if (open[b] && row[b] != request.where.row && !has_hit[b] && can_pre(b, t)) begin
          open[b]  = 1'b0;
          t_pre[b] = t;
          done     = 1'b1;
        end
      end

      cycle++;
      if (cycle > 64'd50_000_000) begin
        tb_log::error("ideal scheduler did not finish");
        return 0.0;
      end
    end

    if (last_data < first_data) return 0.0;
    return 100.0 * real'(data_cycles) / real'(last_data - first_data + 1);
  endfunction
endclass
