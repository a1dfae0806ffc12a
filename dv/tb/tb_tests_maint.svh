// =============================================================================
// tb_tests_maint.svh : refresh, ZQ, power states, scrub and ordering cases
// =============================================================================

localparam bit [11:0] RegScrubStart = 12'h08C;
localparam bit [11:0] RegScrubEnd = 12'h090;

// =============================================================================
// Maintenance watcher
// =============================================================================

int     watch_seen         [2][NumCmdKinds];
longint watch_times        [2][NumCmdKinds][$];
int     watch_lead_max     [2];
int     watch_fill_max     [2];
int     watch_lag_max      [2];
longint watch_srx_cycle    [2];
longint watch_srx_to_rd_min;
int     watch_lp_requests;
int     watch_lp_acks;
int     watch_srx_in_lp;
bit     watch_lp_req_last;
bit     watch_lp_ack_last;
bit     watch_started;

// Background reads of one port, a pool of pages and a bank group mask
int        load_port = -1;
int        load_limit;
bit [29:0] load_pages[$];
int        load_bg   = -1;

function automatic void load_step();
  bit [29:0] line;
  if (load_port < 0 || load_pages.size() == 0) return;
  if (master[load_port].outstanding() >= load_limit) return;
  line = load_pages[rng.below(load_pages.size())];
  if (load_bg >= 0) line += 30'(4 * rng.below(16) + load_bg);
  else line += 30'(rng.below(64));
  master[load_port].submit(line_txn(1'b0, line, '0, '1, 8'(load_port)));
endfunction

always @(posedge clk) load_step();

function automatic int rank_count();
  return 1 + dram_cfg.two_ranks;
endfunction

function automatic longint refresh_interval_nck();
  return longint'(dram_cfg.refi / dram_cfg.ref_mode);
endfunction

function automatic int refresh_limit();
  return 8 * dram_cfg.ref_mode;
endfunction

// Intervals a REF can wait for room once uncertain REF have raised the
// floors: from the lowest debt the room rule allows to the pull-in floor,
// then one tick for each REF of a whole count, and at least four
function automatic int room_wait_intervals();
  int wait_intervals;
  wait_intervals = refresh_limit() - race_pull_in_limit() + dram_cfg.ref_mode + 1;
  return (wait_intervals < 4) ? 4 : wait_intervals;
endfunction

// Intervals completed since the device started its deadline count
function automatic longint elapsed_intervals(int r);
  longint now;
  now = 4 * u_phy.cycle;
  if (u_phy.rank[r].ref_start_t <= 0 || now < u_phy.rank[r].ref_start_t) return 0;
  return (now - u_phy.rank[r].ref_start_t) / refresh_interval_nck();
endfunction

// REF count of the device, less pulled-in credit dropped at SRX
function automatic longint refresh_position(int r);
  return u_phy.rank[r].refs_done;
endfunction

function automatic int refreshes_done(int r);
  return u_phy.cmd_count(r, CmdRef);
endfunction

function automatic int reads_done(int r);
  return u_phy.cmd_count(r, CmdRd) + u_phy.cmd_count(r, CmdRda);
endfunction

// Commands are stamped with the cycle in which the device model took them
function automatic void watch_step();
  tb_cmd_e kinds[6] = '{CmdRef, CmdZqcs, CmdPde, CmdPdx, CmdSre, CmdSrx};
  int      count;
  longint  lead;
  longint  gap;
  begin
    for (int r = 0; r < rank_count(); r++) begin
      foreach (kinds[k]) begin
        count = u_phy.cmd_count(r, kinds[k]);
        while (watch_seen[r][kinds[k]] < count) begin
          watch_seen[r][kinds[k]]++;
          watch_times[r][kinds[k]].push_back(longint'(tb_log::cycle));
          if (kinds[k] == CmdSrx) begin
            watch_srx_cycle[r] = longint'(tb_log::cycle);
            if (watch_lp_req_last || watch_lp_ack_last) watch_srx_in_lp++;
          end
        end
      end

      // First read after each SRX
      count = reads_done(r);
      if (watch_seen[r][CmdRd] < count) begin
        if (watch_srx_cycle[r] >= 0) begin
          gap = 4 * (longint'(tb_log::cycle) - watch_srx_cycle[r]);
          if (gap < watch_srx_to_rd_min) watch_srx_to_rd_min = gap;
          watch_srx_cycle[r] = -1;
        end
        watch_seen[r][CmdRd] = count;
      end

      // Refresh position against the device grid, outside self-refresh. The
      // regular REF of the current interval is not a pulled-in one.
      if (!u_phy.model.chan.in_sr[r] && u_phy.rank[r].ref_start_t > 0) begin
        lead = refresh_position(r) - elapsed_intervals(r);
        if (lead - 1 > watch_lead_max[r]) watch_lead_max[r] = int'(lead - 1);
        if (-lead > watch_lag_max[r]) watch_lag_max[r] = int'(-lead);
        if (lead > watch_fill_max[r]) watch_fill_max[r] = int'(lead);
      end
    end

    // DFI low-power handshake
    if (dfi_lp_ctrl_req && !watch_lp_req_last) watch_lp_requests++;
    if (dfi_lp_ctrl_ack && !watch_lp_ack_last) watch_lp_acks++;
    watch_lp_req_last = dfi_lp_ctrl_req;
    watch_lp_ack_last = dfi_lp_ctrl_ack;
  end
endfunction

always @(negedge clk) if (watch_started) watch_step();

task automatic watch_begin();
  for (int r = 0; r < 2; r++) begin
    for (int k = 0; k < NumCmdKinds; k++) begin
      watch_seen[r][k] = u_phy.cmd_count(r, tb_cmd_e'(k));
      watch_times[r][k].delete();
    end
    watch_seen[r][CmdRd] = reads_done(r);
    watch_lead_max[r]    = 0;
    watch_fill_max[r]    = 0;
    watch_lag_max[r]     = 0;
    watch_srx_cycle[r]   = -1;
  end
  watch_srx_to_rd_min = 64'd1 << 40;
  watch_lp_requests   = 0;
  watch_lp_acks       = 0;
  watch_srx_in_lp     = 0;
  watch_started = 1'b1;
  @(negedge clk);
endtask

// Postponed and pulled-in refreshes within the mode limit, REF count near
// the elapsed intervals, EVT4 against the DFI
task automatic check_refresh_totals();
  bit [31:0] count;
  longint    dfi_before;
  longint    dfi_after;
  longint    elapsed;
  int        refs;

  for (int r = 0; r < rank_count(); r++) begin
    refs    = int'(refresh_position(r));
    elapsed = elapsed_intervals(r);
    $display(
        "MEASURE rank %0d: %0d REF (%0d counted) over %0d intervals of %0d nCK, max postponed %0d, max pulled in %0d (limit %0d)",
        r, refreshes_done(r), refs, elapsed, refresh_interval_nck(), watch_lag_max[r],
        watch_lead_max[r], refresh_limit());
    if (refreshes_done(r) == 0) tb_log::error($sformatf("rank %0d saw no REF", r));
    if (longint'(refs) > elapsed + 1 + refresh_limit() ||
        longint'(refs) + refresh_limit() < elapsed)
      tb_log::error($sformatf(
                    "rank %0d: %0d REF after %0d intervals, more than %0d apart",
                    r,
                    refs,
                    elapsed,
                    refresh_limit()
                    ));
    if (watch_lag_max[r] > refresh_limit())
      tb_log::error($sformatf("rank %0d: %0d refreshes postponed", r, watch_lag_max[r]));
    if (watch_lead_max[r] > refresh_limit())
      tb_log::error($sformatf("rank %0d: %0d refreshes pulled in", r, watch_lead_max[r]));
  end

  dfi_before = u_mon.counts[CmdRef];
  read_event(EvtRef, count);
  dfi_after = u_mon.counts[CmdRef];
  if (longint'(count) < dfi_before || longint'(count) > dfi_after)
    tb_log::error($sformatf(
                  "EVT4 reads %0d, the DFI carried %0d to %0d REF", count, dfi_before, dfi_after));
endtask

// =============================================================================
// Common steps
// =============================================================================

function automatic tb_dram_cfg_t maint_cfg(int mode, int refi, bit two_ranks);
  tb_dram_cfg_t cfg;
  cfg               = ddr4_3200();
  cfg.check_refresh = 1;
  cfg.ref_mode      = mode;
  cfg.refi          = refi;
  cfg.two_ranks     = two_ranks;
  return cfg;
endfunction

// Random bursts on the given ports until the cycle budget is spent
task automatic run_random_for(bit [NumPorts-1:0] ports, int cycles, int max_open);
  tb_axi_txn txn;
  repeat (cycles) begin
    foreach (master[p]) begin
      if (ports[p] && master[p].outstanding() < max_open) begin
        txn = traffic.make(p);
        if (txn != null) master[p].submit(txn);
      end
    end
    @(posedge clk);
  end
  wait_idle();
endtask

task automatic set_power(int pd_idle, int sr_idle, bit pd_en, bit sr_en);
  reg_write(RegPwr, pack2(pd_idle, sr_idle));
  reg_write(RegPwr2, {30'h0, sr_en, pd_en});
endtask

task automatic set_scrub(bit [29:0] first, bit [29:0] last, int interval, bit enable);
  reg_write(RegScrub, {1'b0, 7'h0, 24'h0});
  reg_write(RegScrubStart, {2'b0, first});
  reg_write(RegScrubEnd, {2'b0, last});
  reg_write(RegScrub, {enable, 7'h0, 24'(interval)});
endtask

// Polls STATUS until a rank reports sleep, returns the cycles waited or -1
task automatic wait_sleep(bit [1:0] ranks, int limit, output int waited);
  bit [31:0] status;
  waited = 0;
  status = '0;
  while (waited < limit) begin
    reg_read(RegStatus, status);
    if ((status[9:8] & ranks) == ranks) return;
    wait_cycles(8);
    waited += 12;
  end
  waited = -1;
endtask

function automatic bit [63:0] partial_strobes();
  bit [63:0] strb;
  strb = rng.next();
  if (strb == '1) strb[rng.below(64)] = 1'b0;
  return strb;
endfunction

// Pages in pairs that differ only in the rank bit, so traffic reaches both
function automatic void pick_rank_pages(int pairs, ref bit [29:0] pages[$]);
  bit [29:0] page;
  for (int k = 0; k < pairs; k++) begin
    page = random_page() & ~30'h800;
    if (!map.two_ranks) page = random_page();
    pages.push_back(page);
    if (map.two_ranks) pages.push_back(page | 30'h800);
  end
endfunction

// True while the device holds the newest version of the line
function automatic bit line_settled(bit [29:0] line);
  tb_version version;
  version = model.newest(line);
  if (version == null || model.owners.exists(line)) return 1'b0;
  return 576'(backdoor_read(line)) == tb_ecc::encode_line(version.data, version.ue == 8'hFF);
endfunction

// =============================================================================
// refresh, refresh_2x and refresh_4x
// =============================================================================

// tREFI is shortened in the register and the device alike, tRFC stays real
task automatic test_refresh(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  int                  cycles;

  cfg                   = maint_cfg(mode, (mode == 1) ? 1560 : 3120, mode == 1);
  settings              = ctrl_defaults();
  settings.page_policy0 = seed % 3;
  settings.page_policy1 = settings.page_policy0;
  start(cfg, settings);
  watch_begin();

  pick_rank_pages(2, pages);
  pages.push_back(next_row_page(pages[0]));
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);

  cycles = 12 * cfg.refi / 4;
  random_pace(10, 70);
  run_random_for(4'b1111, cycles, 8);
  check_refresh_totals();
endtask

// =============================================================================
// refresh_idle
// =============================================================================

task automatic test_refresh_idle();
  /*verilator no_inline_task*/
  tb_dram_cfg_t cfg;
  int           early    [2];
  int           settle;
  int           intervals;

  cfg = maint_cfg(1, 12480, 1'b1);
  start(cfg, ctrl_defaults());
  watch_begin();

  // Eight pulled-in REF take 8 tRFC, and the first tick is one interval away
  settle = 8 * model.rfc_cycles + 400;
  wait_cycles(settle);
  for (int r = 0; r < 2; r++) begin
    early[r] = refreshes_done(r);
    $display("MEASURE rank %0d: %0d REF in the first %0d cycles after init (expected 8)", r,
             early[r], settle);
    if (early[r] < 8) tb_log::error($sformatf("rank %0d pulled in only %0d REF", r, early[r]));
  end

  intervals = 10;
  wait_cycles(intervals * cfg.refi / 4);
  check_refresh_totals();
  for (int r = 0; r < 2; r++) begin
    if (watch_fill_max[r] < refresh_limit())
      tb_log::error($sformatf(
                    "rank %0d: an idle rank ran only %0d refreshes ahead, expected %0d",
                    r,
                    watch_fill_max[r],
                    refresh_limit()
                    ));
  end
endtask

// =============================================================================
// zq
// =============================================================================

task automatic zq_gaps(int r, int from, output longint shortest, output longint longest);
  longint gap;
  shortest = 64'd1 << 40;
  longest  = 0;
  for (int k = from + 1; k < watch_times[r][CmdZqcs].size(); k++) begin
    gap = watch_times[r][CmdZqcs][k] - watch_times[r][CmdZqcs][k-1];
    if (gap < shortest) shortest = gap;
    if (gap > longest) longest = gap;
  end
endtask

task automatic test_zq();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  bit           [29:0] pages         [$];
  int                  interval;
  int                  idle_count    [2];
  int                  busy_limit;
  longint              shortest;
  longint              longest;

  cfg = maint_cfg(1, 1560, 1'b1);
  start(cfg, ctrl_defaults());
  pick_rank_pages(2, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  wait_quiet(100, 20000);

  interval = 1200;
  reg_write(RegZq, {1'b1, 7'h0, 24'(interval)});
  watch_begin();

  // Idle ranks calibrate on their own, one interval apart
  wait_cycles(8 * interval);
  for (int r = 0; r < 2; r++) begin
    idle_count[r] = watch_times[r][CmdZqcs].size();
    zq_gaps(r, 1, shortest, longest);
    $display("MEASURE rank %0d idle: %0d ZQCS, gaps %0d to %0d cycles (interval %0d)", r,
             idle_count[r], shortest, longest, interval);
    if (idle_count[r] < 6) tb_log::error($sformatf("rank %0d: only %0d ZQCS while idle", r,
                                                    idle_count[r]));
    if (shortest < interval)
      tb_log::error($sformatf("rank %0d: ZQCS %0d cycles apart, interval %0d", r, shortest,
                              interval));
    if (longest > interval + model.rfc_cycles + 64)
      tb_log::error($sformatf("rank %0d: idle ZQCS %0d cycles apart, interval %0d", r, longest,
                              interval));
  end

  // Under traffic a due ZQCS waits at most for the next forced REF
  random_pace(10, 70);
  run_random_for(4'b1111, 10 * interval, 8);
  busy_limit = interval + (refresh_limit() + 1) * cfg.refi / 4 + model.rfc_cycles + 64;
  for (int r = 0; r < 2; r++) begin
    zq_gaps(r, idle_count[r], shortest, longest);
    $display("MEASURE rank %0d busy: %0d ZQCS, gaps %0d to %0d cycles (limit %0d)", r,
             watch_times[r][CmdZqcs].size() - idle_count[r], shortest, longest, busy_limit);
    if (watch_times[r][CmdZqcs].size() - idle_count[r] < 2)
      tb_log::error($sformatf("rank %0d: fewer than two ZQCS under traffic", r));
    if (shortest < interval)
      tb_log::error($sformatf("rank %0d: ZQCS %0d cycles apart, interval %0d", r, shortest,
                              interval));
    if (longest > busy_limit)
      tb_log::error($sformatf("rank %0d: ZQCS %0d cycles apart under traffic, limit %0d", r,
                              longest, busy_limit));

    // A busy rank calibrates right after a refresh, unless its ZQCS is late
    for (int k = idle_count[r] + 1; k < watch_times[r][CmdZqcs].size(); k++) begin
      longint zq_time;
      longint gap;
      bit     after_ref;
      zq_time   = watch_times[r][CmdZqcs][k];
      gap       = zq_time - watch_times[r][CmdZqcs][k-1];
      after_ref = 1'b0;
      foreach (watch_times[r][CmdRef][i]) begin
        if (watch_times[r][CmdRef][i] <= zq_time &&
            zq_time - watch_times[r][CmdRef][i] <= model.rfc_cycles + 64)
          after_ref = 1'b1;
      end
      if (!after_ref && gap < 2 * interval)
        tb_log::error($sformatf("rank %0d: busy ZQCS at %0d not right after a REF", r, zq_time));
    end
  end
  check_refresh_totals();
endtask

// =============================================================================
// powerdown
// =============================================================================

task automatic test_powerdown();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  bit           [29:0] pages       [$];
  int                  waited;
  int                  slept;
  int                  rounds;

  cfg = maint_cfg(1, 12480, 1'b1);
  start(cfg, ctrl_defaults());
  pick_rank_pages(2, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  set_power(32, 16'hFFFF, 1'b1, 1'b0);
  watch_begin();

  rounds = 6;
  slept  = 0;
  for (int round = 0; round < rounds; round++) begin
    random_pace(10, 80);
    run_random_for(4'b1111, rng.range(200, 800), 6);

    // Both ranks pull in their credit first, then enter power-down
    wait_sleep(2'b11, 8 * model.rfc_cycles + 600, waited);
    if (waited >= 0) slept++;
    else tb_log::error($sformatf("round %0d: STATUS.rank_sleep never showed both ranks", round));
    wait_cycles(rng.range(0, 400));
  end
  run_random_for(4'b1111, 300, 6);

  for (int r = 0; r < 2; r++) begin
    $display("MEASURE rank %0d: %0d PDE, %0d PDX", r, watch_times[r][CmdPde].size(),
             watch_times[r][CmdPdx].size());
    if (watch_times[r][CmdPde].size() < rounds)
      tb_log::error($sformatf("rank %0d entered power-down %0d times in %0d idle gaps", r,
                              watch_times[r][CmdPde].size(), rounds));
    if (watch_times[r][CmdPdx].size() < watch_times[r][CmdPde].size() - 1)
      tb_log::error($sformatf("rank %0d: %0d PDE but %0d PDX", r, watch_times[r][CmdPde].size(),
                              watch_times[r][CmdPdx].size()));
  end
  $display("MEASURE rank_sleep seen in %0d of %0d idle gaps, max read latency %0d cycles", slept,
           rounds, model.max_read_latency);
  check_refresh_totals();
endtask

// =============================================================================
// selfrefresh
// =============================================================================

task automatic test_selfrefresh();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  bit           [29:0] pages       [$];
  int                  waited;
  int                  slept;
  int                  rounds;
  int                  xsdll;

  cfg = maint_cfg(1, 12480, 1'b1);
  start(cfg, ctrl_defaults());
  pick_rank_pages(2, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  traffic.write_pct = 50;
  set_power(16'hFFFF, 200, 1'b0, 1'b1);
  watch_begin();

  rounds = 5;
  slept  = 0;
  for (int round = 0; round < rounds; round++) begin
    random_pace(10, 80);
    run_random_for(4'b1111, rng.range(200, 600), 6);
    wait_sleep(2'b11, 8 * model.rfc_cycles + 1200, waited);
    if (waited >= 0) slept++;
    else tb_log::error($sformatf("round %0d: the ranks never reported sleep", round));
    wait_cycles(rng.range(50, 600));
  end
  run_random_for(4'b1111, 300, 6);

  xsdll = dram_cfg.xsdll;
  for (int r = 0; r < 2; r++) begin
    $display("MEASURE rank %0d: %0d SRE, %0d SRX", r, watch_times[r][CmdSre].size(),
             watch_times[r][CmdSrx].size());
    if (watch_times[r][CmdSre].size() < rounds)
      tb_log::error($sformatf("rank %0d entered self-refresh %0d times in %0d idle gaps", r,
                              watch_times[r][CmdSre].size(), rounds));
    if (watch_times[r][CmdSrx].size() != watch_times[r][CmdSre].size())
      tb_log::error($sformatf("rank %0d: %0d SRE but %0d SRX after traffic", r,
                              watch_times[r][CmdSre].size(), watch_times[r][CmdSrx].size()));
  end
  $display(
      "MEASURE DFI low-power requests %0d, acknowledges %0d, SRX during the handshake %0d, first read %0d nCK after SRX (tXSDLL %0d)",
      watch_lp_requests, watch_lp_acks, watch_srx_in_lp, watch_srx_to_rd_min, xsdll);
  if (watch_lp_requests < rounds || watch_lp_acks < rounds)
    tb_log::error($sformatf("DFI low-power handshake seen %0d times in %0d idle gaps",
                            watch_lp_acks, rounds));
  if (watch_srx_in_lp != 0)
    tb_log::error($sformatf("%0d SRX while the DFI low-power request or acknowledge was high",
                            watch_srx_in_lp));
  if (watch_srx_to_rd_min < xsdll - 4)
    tb_log::error($sformatf("read %0d nCK after SRX, tXSDLL %0d", watch_srx_to_rd_min, xsdll));
  check_refresh_totals();
endtask

// =============================================================================
// selfref_queued
// =============================================================================

// Writes arrive around the moment the idle rank goes to self-refresh, while
// a scrub read of the same rank falls due. The offset sweeps the entry window.
task automatic test_selfref_queued();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  bit           [29:0] pages       [$];
  bit           [29:0] line;
  bit           [29:0] lines       [$];
  tb_axi_txn           txn;
  tb_axi_txn           writes      [$];
  int                  sr_idle;
  int                  offset;
  int                  sre_before;
  int                  in_sr_at_submit;
  int                  sre_after_submit;
  int                  ce_injected;

  cfg = maint_cfg(1, 12480, 1'b0);
  start(cfg, ctrl_defaults());
  pick_pages(2, pages);
  fill_pages(pages);
  wait_quiet(100, 20000);

  sr_idle = 64;
  set_power(16'hFFFF, sr_idle, 1'b0, 1'b1);
  set_scrub(pages[1], pages[1] + 30'd63, sr_idle + 37, 1'b1);
  watch_begin();
  foreach (master[p]) master[p].set_pace(0, 100);

  in_sr_at_submit  = 0;
  sre_after_submit = 0;
  ce_injected      = 0;
  for (int iter = 0; iter < 48; iter++) begin
    // Quiet until the entry window, then writes on three ports and a read
    wait_quiet(40, 40000);
    offset = rng.range(0, 3 * sr_idle);
    wait_cycles(offset);
    sre_before = watch_times[0][CmdSre].size();
    if (u_phy.model.chan.in_sr[0]) in_sr_at_submit++;

    writes.delete();
    lines.delete();
    for (int k = 0; k < 6; k++) begin
      line = pages[k%2] + 30'(rng.below(64));
      txn = (k % 3 == 2) ? line_txn(1'b1, line, rng.bits512(), partial_strobes(), 8'(k % 3)) :
          line_txn(1'b1, line, rng.bits512(), '1, 8'(k % 3));
      txn.build_segments();
      if (model.write_blocked(txn)) continue;
      master[k%3].submit(txn);
      writes.push_back(txn);
      lines.push_back(line);
    end
    master[3].submit(line_txn(1'b0, pages[rng.below(2)] + 30'(rng.below(64)), '0, '1, 8'h3));
    wait_cycles(8);
    if (watch_times[0][CmdSre].size() != sre_before) sre_after_submit++;
    wait_idle();

    // Every write lands in the device
    foreach (lines[k]) wait_in_dram(lines[k]);
    foreach (lines[k]) master[3].submit(line_txn(1'b0, lines[k], '0, '1, 8'h3));
    wait_idle();

    // A correctable error in the scrub range keeps scrub writebacks coming
    line = pages[1] + 30'(rng.below(64));
    if (line_settled(line)) begin
      backdoor_flip(line, rng.below(8), rng.below(72));
      ce_injected++;
    end
  end

  // Scrub passes correct what is left, with the rank kept awake
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  wait_cycles(2 * 64 * (sr_idle + 37) + 2000);
  set_scrub(pages[1], pages[1] + 30'd63, sr_idle + 37, 1'b0);
  for (int k = 0; k < 64; k++) begin
    wait_in_dram(pages[0] + 30'(k), 200);
    wait_in_dram(pages[1] + 30'(k), 200);
  end

  $display(
      "MEASURE %0d SRE, %0d SRX, writes sent in self-refresh %0d times, SRE within 8 cycles after the writes %0d times, %0d CE injected",
      watch_times[0][CmdSre].size(), watch_times[0][CmdSrx].size(), in_sr_at_submit,
      sre_after_submit, ce_injected);
  if (watch_times[0][CmdSre].size() == 0) tb_log::error("the rank never entered self-refresh");
  if (in_sr_at_submit == 0) tb_log::error("no writes were sent while the rank was in self-refresh");
endtask

// =============================================================================
// scrub
// =============================================================================

task automatic test_scrub();
  /*verilator no_inline_task*/
  bit           [29:0] pages      [$];
  bit           [29:0] first;
  bit           [29:0] line;
  bit           [31:0] ce_before;
  bit           [31:0] ce_after;
  bit           [31:0] info;
  bit           [31:0] where;
  int                  word;
  int                  bit_index;
  int                  interval;
  tb_ecc_word_t        stored;

  start(ddr4_3200(), ctrl_defaults());
  pick_pages(1, pages);
  fill_pages(pages);
  wait_quiet(100, 20000);
  first    = pages[0] + 30'd8;
  interval = 64;

  for (int iter = 0; iter < 4; iter++) begin
    line      = first + 30'(rng.below(16));
    word      = rng.below(8);
    bit_index = rng.below(72);
    wait_in_dram(line);
    backdoor_flip(line, word, bit_index);
    stored = tb_ecc::decode_word(backdoor_read(line) [word]);
    if (!stored.ce) tb_log::error("injected error does not decode as correctable");

    reg_write(RegEccLogInfo, 32'h8000_0000);
    reg_read(RegEccCeCnt, ce_before);
    set_scrub(first, first + 30'd15, interval, 1'b1);

    // One pass of the 16 lines and the writeback
    wait_in_dram(line, 16 * interval + 2000);
    set_scrub(first, first + 30'd15, interval, 1'b0);
    wait_quiet(50, 20000);

    reg_read(RegEccCeCnt, ce_after);
    reg_read(RegEccLogInfo, info);
    reg_read(RegEccLogAddr, where);
    $display("MEASURE word %0d bit %0d: ECC_CE_CNT +%0d, ECC_LOG_INFO %h", word, bit_index,
             ce_after - ce_before, info);
    if (ce_after == ce_before) tb_log::error("ECC_CE_CNT did not move on a scrubbed error");
    if (!info[31] || !info[9] || info[8] || info[7:0] != bit_syndrome(bit_index))
      tb_log::error($sformatf(
                    "ECC_LOG_INFO %h, expected valid, scrub, not ue, syndrome %h",
                    info,
                    bit_syndrome(bit_index)
                    ));
    if (where[29:0] != map.log_address(line))
      tb_log::error($sformatf("ECC_LOG_ADDR %h, expected %h", where, map.log_address(line)));
  end

  // Lines outside the range are never touched
  line = pages[0] + 30'd40;
  wait_in_dram(line);
  backdoor_flip(line, 1, 7);
  set_scrub(first, first + 30'd15, interval, 1'b1);
  wait_cycles(2 * 16 * interval + 500);
  set_scrub(first, first + 30'd15, interval, 1'b0);
  if (576'(backdoor_read(line)) == tb_ecc::encode_line(model.newest(line).data, 1'b0))
    tb_log::error("a line outside SCRUB_START to SCRUB_END was rewritten");
  backdoor_flip(line, 1, 7);
endtask

// =============================================================================
// scrub_ue_then_read
// =============================================================================

task automatic test_scrub_ue_then_read();
  /*verilator no_inline_task*/
  bit           [ 29:0] pages      [$];
  bit           [ 29:0] line;
  bit           [ 31:0] ue_before;
  bit           [ 31:0] ue_after;
  bit           [ 31:0] info;
  bit           [ 31:0] where;
  bit           [511:0] data;
  bit           [575:0] stored;
  int                   word;
  int                   first_bit;
  int                   second_bit;
  int                   waited;
  tb_axi_txn            txn;

  start(ddr4_3200(), ctrl_defaults());
  pick_pages(1, pages);
  fill_pages(pages);
  wait_quiet(100, 20000);

  for (int iter = 0; iter < 3; iter++) begin
    line       = pages[0] + 30'(16 + 8 * iter + rng.below(8));
    word       = rng.below(8);
    first_bit  = rng.below(64);
    second_bit = (first_bit + 1 + rng.below(70)) % 72;
    wait_in_dram(line);
    backdoor_flip(line, word, first_bit);
    backdoor_flip(line, word, second_bit);
    stored = 576'(backdoor_read(line));
    data   = model.newest(line).data;
    data[64*word+first_bit] = ~data[64*word+first_bit];
    if (second_bit < 64) data[64*word+second_bit] = ~data[64*word+second_bit];
    model.preset(line, data, 8'(1 << word));

    // The scrubber meets the error first
    clear_ecc_status();
    reg_read(RegEccUeCnt, ue_before);
    set_scrub(line - 30'd2, line + 30'd2, 32, 1'b1);
    waited   = 0;
    ue_after = ue_before;
    while (ue_after == ue_before && waited < 4000) begin
      wait_cycles(16);
      waited += 20;
      reg_read(RegEccUeCnt, ue_after);
    end
    reg_read(RegEccLogInfo, info);
    reg_read(RegEccLogAddr, where);
    wait_cycles(5 * 32 + 200);
    set_scrub(line - 30'd2, line + 30'd2, 32, 1'b0);
    wait_quiet(50, 20000);

    $display("MEASURE word %0d bits %0d and %0d: scrub logged after %0d cycles, ECC_LOG_INFO %h",
             word, first_bit, second_bit, waited, info);
    if (ue_after == ue_before) tb_log::error("the scrubber did not count the double-bit error");
    if (!info[31] || !info[8] || !info[9])
      tb_log::error($sformatf("ECC_LOG_INFO %h, expected valid, ue and scrub", info));
    if (where[29:0] != map.log_address(line))
      tb_log::error($sformatf("ECC_LOG_ADDR %h, expected %h", where, map.log_address(line)));
    if (576'(backdoor_read(line)) != stored)
      tb_log::error($sformatf("the scrubber changed the uncorrectable %s", map.text(line)));

    // Then a demand read, poisoned on the beat of the bad word
    clear_ecc_status();
    reg_read(RegEccUeCnt, ue_before);
    txn = line_txn(1'b0, line);
    run_txn(1 + iter % 3, txn);
    wait_cycles(4);
    reg_read(RegEccUeCnt, ue_after);
    reg_read(RegEccLogInfo, info);
    if (ue_after != ue_before + 1)
      tb_log::error($sformatf("demand read moved ECC_UE_CNT from %0d to %0d", ue_before, ue_after));
    if (!info[31] || !info[8] || info[9])
      tb_log::error($sformatf("ECC_LOG_INFO %h after the demand read, expected ue only", info));
    for (int beat = 0; beat < 2; beat++)
      if (txn.ruser[beat] != (word / 4 == beat))
        tb_log::error($sformatf("beat %0d RUSER %0d, bad word %0d", beat, txn.ruser[beat], word));

    // A full write repairs the line
    txn = line_txn(1'b1, line, rng.bits512());
    run_txn(0, txn);
    wait_in_dram(line);
  end
endtask

// =============================================================================
// refresh_urgent
// =============================================================================

// Three ports keep the rank busy so every REF is forced, while the urgent
// port keeps reads outstanding across each deadline
task automatic test_refresh_urgent();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] read_pages  [$];
  bit           [29:0] write_pages [$];
  bit           [29:0] line;
  tb_axi_txn           urgent      [$];
  tb_axi_txn           txn;
  int                  cycles;
  int                  across;
  int                  running;
  longint              crossed;
  longint              worst_across;
  longint              latency;

  cfg                     = maint_cfg(1, 1560, 1'b0);
  settings                = ctrl_defaults();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 3;
  start(cfg, settings);
  pick_pages(4, read_pages);
  pick_pages(48, write_pages);
  fill_pages(read_pages);
  wait_quiet(100, 20000);
  watch_begin();

  cycles = 14 * cfg.refi / 4;
  foreach (master[p]) master[p].set_pace(0, 100);
  across       = 0;
  running      = 0;
  worst_across = 0;
  for (int cycle = 0; cycle < cycles || urgent.size() != 0; cycle++) begin
    if (cycle < cycles) begin
      for (int p = 0; p < 3; p++) begin
        if (master[p].outstanding() < 16) begin
          line = write_pages[3*rng.below(16)+p] + 30'(rng.below(64));
          master[p].submit(line_txn(1'b1, line, rng.bits512(), '1, 8'(p)));
        end
      end
      if (master[3].outstanding() < 4) begin
        txn = line_txn(1'b0, read_pages[rng.below(4)] + 30'(rng.below(64)), '0, '1, 8'(rng.below(4)));
        master[3].submit(txn);
        urgent.push_back(txn);
      end
    end
    @(posedge clk);
    while (urgent.size() != 0 && urgent[0].done) begin
      txn = urgent.pop_front();
      crossed = longint'(tb_log::refreshes - txn.ref_mark) + txn.ref_running;
      if (crossed != 0) begin
        across++;
        if (txn.ref_running != 0) running++;
        latency = txn.t_done - txn.t_addr - model.rfc_cycles * crossed;
        if (latency > worst_across) worst_across = latency;
      end
    end
  end
  wait_idle();

  // Latency beyond the tRFC of each REF that ran during the read
  $display(
      "MEASURE urgent reads: max %0d cycles over %0d, %0d crossed a REF (%0d with the REF running at AR), max %0d cycles beyond tRFC (limit %0d)",
      model.max_urgent_latency, model.urgent_reads, across, running, worst_across,
      model.urgent_bound);
  if (across == 0) tb_log::error("no urgent read was outstanding across a REF");
  if (running == 0) tb_log::error("no urgent read arrived while a REF of its rank was running");
  if (worst_across > model.urgent_bound)
    tb_log::error($sformatf("urgent read across a REF took %0d cycles beyond tRFC", worst_across));
  if (watch_lag_max[0] < refresh_limit() - 1)
    tb_log::error($sformatf(
                  "refresh was postponed by at most %0d, so no deadline was reached",
                  watch_lag_max[0]
                  ));
  check_refresh_totals();
endtask

// =============================================================================
// same_id_order
// =============================================================================

// R1 waits behind row hits of another row of its bank while V1, R2 and V2
// pass, then a burst of writes forces a drain. R1 entered before V1 and R2
// entered between V1 and V2, so R1 returns V0 and R2 returns V1.
task automatic test_same_id_order();
  /*verilator no_inline_task*/
  tb_ctrl_t         settings;
  bit        [29:0] pages      [$];
  bit        [29:0] hit_page;
  bit        [29:0] drain_page;
  bit        [29:0] line;
  bit        [511:0] values    [3];
  tb_axi_txn        first_read;
  tb_axi_txn        second_read;
  tb_axi_txn        write;
  int               late;

  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  start(ddr4_3200(), settings);
  pick_pages(2, pages);
  hit_page   = next_row_page(pages[0]);
  drain_page = pages[1];
  pages.push_back(hit_page);
  fill_pages(pages);
  wait_quiet(100, 20000);
  random_pace(10, 80);
  master[2].set_pace(0, 100);
  late = 0;

  for (int iter = 0; iter < 8; iter++) begin
    line      = pages[0] + 30'(rng.below(64));
    values[0] = rng.bits512();
    values[1] = rng.bits512();
    values[2] = rng.bits512();
    run_txn(1, line_txn(1'b1, line, values[0], '1, 8'h1));
    wait_in_dram(line);

    // Row hits on the bank of L from port 2
    load_pages.delete();
    load_pages.push_back(hit_page);
    load_bg    = int'(line[1:0]);
    load_limit = 16;
    load_port  = 2;
    wait_cycles(rng.range(10, 40));

    first_read = line_txn(1'b0, line, '0, '1, 8'h5);
    master[0].submit(first_read);
    while (first_read.t_addr < 0) @(posedge clk);
    wait_cycles(32 + rng.range(0, 20));

    write = line_txn(1'b1, line, values[1], '1, 8'h1);
    run_txn(1, write);
    wait_cycles(rng.range(0, 20));
    second_read = line_txn(1'b0, line, '0, '1, 8'h5);
    master[0].submit(second_read);
    while (second_read.t_addr < 0) @(posedge clk);
    wait_cycles(32 + rng.range(0, 20));
    master[1].submit(line_txn(1'b1, line, values[2], '1, 8'h1));

    // Enough writes to pass the high watermark
    for (int k = 0; k < 56; k++)
      master[3].submit(line_txn(1'b1, drain_page + 30'(k % 64), rng.bits512(), '1, 8'h3));
    wait_txn(first_read);
    if (first_read.t_done > write.t_done) late++;
    load_port = -1;
    wait_idle();

    if (first_read.t_done > second_read.t_done)
      tb_log::error("second same-ID read returned before the first");
    if (read_value(first_read) != values[0])
      tb_log::error($sformatf(
                    "R1 of %s did not return V0%s",
                    map.text(line),
                    read_value(first_read) == values[2] ? ", it returned V2" :
                    read_value(first_read) == values[1] ? ", it returned V1" : ""
                    ));
    if (read_value(second_read) != values[1])
      tb_log::error($sformatf(
                    "R2 of %s did not return V1%s",
                    map.text(line),
                    read_value(second_read) == values[0] ? ", it returned V0" :
                    read_value(second_read) == values[2] ? ", it returned V2" : ""
                    ));
    wait_in_dram(line);
  end
  $display("MEASURE R1 still waiting after the B of V1 in %0d of 8 rounds", late);
endtask

// =============================================================================
// urgent_chain
// =============================================================================

// Port 2 keeps the controller in read mode, so W1 and W2 stay queued under
// the high watermark when the urgent read of their line arrives
task automatic test_urgent_chain();
  /*verilator no_inline_task*/
  tb_ctrl_t         settings;
  bit        [29:0] pages      [$];
  bit        [29:0] line;
  bit        [511:0] first_data;
  bit        [511:0] second_data;
  bit        [511:0] expected;
  bit        [63:0] strb;
  tb_axi_txn        first_write;
  tb_axi_txn        second_write;
  tb_axi_txn        read;
  tb_daddr_t        where;
  int               queued;
  longint           worst;
  longint           latency;
  bit               written;

  settings                = ctrl_defaults();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 0;
  start(ddr4_3200(), settings);
  pick_pages(3, pages);
  fill_pages(pages);
  wait_quiet(100, 20000);
  foreach (master[p]) master[p].set_pace(0, 100);
  queued = 0;
  worst  = 0;

  for (int iter = 0; iter < 16; iter++) begin
    line        = pages[0] + 30'(rng.below(64));
    first_data  = rng.bits512();
    second_data = rng.bits512();
    strb        = partial_strobes();
    expected    = merge_line(first_data, second_data, strb);
    where       = map.decode(line);

    load_pages.delete();
    load_pages.push_back(pages[1]);
    load_pages.push_back(pages[2]);
    load_bg    = -1;
    load_limit = 12;
    load_port  = 2;
    wait_cycles(20);

    u_mon.log_cmds.delete();
    u_mon.log_on = 1'b1;
    first_write  = line_txn(1'b1, line, first_data, '1, 8'h1);
    second_write = line_txn(1'b1, line, second_data, strb, 8'h1);
    master[1].submit(first_write);
    master[1].submit(second_write);
    wait_txn(second_write);
    wait_cycles(rng.range(0, 6));

    read = line_txn(1'b0, line, '0, '1, 8'h0);
    master[0].submit(read);
    wait_txn(read);
    load_port    = -1;
    u_mon.log_on = 1'b0;

    written = 1'b0;
    foreach (u_mon.log_cmds[i]) begin
      if (u_mon.log_cmds[i].cycle <= read.t_addr && is_write(u_mon.log_cmds[i].cmd.kind) &&
          u_mon.log_cmds[i].cmd.bg == where.bg && u_mon.log_cmds[i].cmd.ba == where.ba &&
          u_mon.log_cmds[i].cmd.col == 8 * where.col)
        written = 1'b1;
    end
    if (!written) queued++;
    latency = read.t_done - read.t_addr;
    if (latency > worst) worst = latency;
    if (read_value(read) != expected)
      tb_log::error($sformatf("urgent read of %s did not return W2 merged over W1",
                              map.text(line)));
    wait_idle();
    wait_in_dram(line);
  end
  $display(
      "MEASURE urgent read behind W1 and W2: max %0d cycles, both writes still queued in %0d of 16 rounds",
      worst, queued);
  if (queued == 0) tb_log::error("the writes were always issued before the urgent read arrived");
endtask

// =============================================================================
// scrub_race
// =============================================================================

task automatic test_scrub_race();
  /*verilator no_inline_task*/
  bit           [29:0] pages      [$];
  bit           [29:0] first;
  bit           [29:0] line;
  bit           [31:0] ce_before;
  bit           [31:0] ce_after;
  tb_axi_txn           txn;
  int                  injected;
  int                  cycles;
  int                  port;

  start(ddr4_3200(), ctrl_defaults());
  pick_pages(1, pages);
  fill_pages(pages);
  wait_quiet(100, 20000);
  first = pages[0] + 30'd16;
  reg_read(RegEccCeCnt, ce_before);
  set_scrub(first, first + 30'd7, 24, 1'b1);
  random_pace(20, 80);

  injected = 0;
  cycles   = 20000;
  for (int cycle = 0; cycle < cycles; cycle++) begin
    port = rng.below(4);
    if (master[port].outstanding() < 4 && rng.chance(20)) begin
      line = first + 30'(rng.below(8));
      case (rng.below(3))
        0:       txn = line_txn(1'b1, line, rng.bits512(), partial_strobes(), 8'(port));
        1:       txn = line_txn(1'b1, line, rng.bits512(), '1, 8'(port));
        default: txn = line_txn(1'b0, line, '0, '1, 8'(port));
      endcase
      txn.build_segments();
      if (!txn.write || !model.write_blocked(txn)) master[port].submit(txn);
    end

    // One flipped bit at a time in a settled line
    if (cycle % 40 == 0) begin
      line = first + 30'(rng.below(8));
      if (line_settled(line)) begin
        backdoor_flip(line, rng.below(8), rng.below(72));
        injected++;
      end
    end
    @(posedge clk);
  end
  wait_idle();

  // Two more passes with no new errors, then the device must match the model
  wait_cycles(2 * 8 * 24 + 400);
  set_scrub(first, first + 30'd7, 24, 1'b0);
  wait_quiet(50, 20000);
  reg_read(RegEccCeCnt, ce_after);
  for (int k = 0; k < 8; k++) wait_in_dram(first + 30'(k), 100);
  for (int k = 0; k < 8; k++) run_txn(k % 4, line_txn(1'b0, first + 30'(k)));
  $display("MEASURE %0d errors injected, ECC_CE_CNT +%0d, %0d writes", injected,
           ce_after - ce_before, model.writes_checked);
  if (injected < 10) tb_log::error($sformatf("only %0d errors injected", injected));
endtask
