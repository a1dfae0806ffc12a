// =============================================================================
// tb_tests_perf.svh : tCCD_L, bandwidth and the urgent bound
// =============================================================================

// =============================================================================
// tccd_l_3200 and tccd_l_1600
// =============================================================================

task automatic test_tccd_l(bit slow);
  /*verilator no_inline_task*/
  tb_ctrl_t         settings;
  bit        [29:0] pages      [$];
  bit        [29:0] lines      [$];
  int               index;
  longint           spacing;
  int               device_gap;
  tb_daddr_t        where;

  settings = ctrl_defaults();
  settings.page_policy0 = 0;
  start(slow ? ddr4_1600() : ddr4_3200(), settings);
  pick_pages(4, pages);
  fill_pages(pages);
  wait_quiet(200);

  // Every line of bank group 0 in the four pages, twice
  for (int round = 0; round < 2; round++)
    foreach (pages[k]) for (int col = 0; col < 16; col++) lines.push_back(pages[k] + 30'(4 * col));
  u_mon.clear();
  u_phy.clear_counters();
  foreach (master[p]) master[p].set_pace(0, 100);
  index = 0;
  while (index < lines.size()) begin
    if (master[index%NumPorts].outstanding() < 8) begin
      master[index%NumPorts].submit(line_txn(1'b0, lines[index], '0, '1, 8'(index % 3)));
      index++;
    end else begin
      @(posedge clk);
    end
  end
  wait_idle();

  where      = map.decode(pages[0]);
  spacing    = u_mon.ccd_same_bg_min;
  device_gap = u_phy.cas_gap_min(where.rank, 0);
  $display("MEASURE closest CAS pair in one bank group: %0d nCK (tCCD_L %0d, device model %0d)",
           spacing, dram_cfg.ccd_l, device_gap);
  if (spacing < dram_cfg.ccd_l)
    tb_log::error(
        $sformatf(
        "CAS commands %0d nCK apart in one bank group, tCCD_L %0d", spacing, dram_cfg.ccd_l));
  if (spacing > dram_cfg.ccd_l + 3)
    tb_log::error($sformatf(
                  "same bank group CAS never closer than %0d nCK, tCCD_L %0d allows %0d",
                  spacing,
                  dram_cfg.ccd_l,
                  dram_cfg.ccd_l + 3
                  ));

  // The whole register set of the speed bin under random traffic
  foreach (pages[i]) traffic.add_page(pages[i]);
  random_pace(30, 50);
  run_random(4'b1111, 120, 6);
endtask

// =============================================================================
// Common steps
// =============================================================================

// Random content in the device and in the model, without DFI traffic
function automatic void place_line(bit [29:0] line);
  bit        [511:0] data;
  tb_daddr_t         where;
  data  = rng.bits512();
  where = map.decode(line);
  u_phy.write_line(where.rank, where.bg, where.ba, where.row, 8 * where.col,
                   tb_line_t'(tb_ecc::encode_line(data, 1'b0)));
  model.preset(line, data);
endfunction

function automatic bit [29:0] random_line();
  return 30'((rng.next() & 64'h7FFF_FFFF_FFFF_FFFF) % map.capacity_lines());
endfunction

// =============================================================================
// seq_bw
// =============================================================================

function automatic bit [29:0] random_region(int pages);
  longint unsigned capacity;
  capacity = map.capacity_lines();
  return 30'(((rng.next() & 64'h7FFF_FFFF_FFFF_FFFF) % (capacity - 64 * pages))) & ~30'h3F;
endfunction

// Stream 1 runs half a row set behind stream 0, so the two never meet in a
// bank. Split streams take one rank each.
function automatic bit [29:0] stream_line(bit [29:0] base, int stream, int k, int lines, bit split);
  int offset;
  if (split) return base + 30'(k % 2048) + (30'(k / 2048) << 12) + (30'(stream) << 11);
  offset = stream * (2048 * ((lines + 2047) / 2048) + 1024);
  return base + 30'(offset + k);
endfunction

task automatic test_seq_bw();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit                  split;
  string               layout;
  bit           [29:0] base;
  int                  issued    [2];
  int                  lines;
  int                  intervals;
  int                  refreshes [2];
  longint              span;
  real                 occupancy;

  split                 = $test$plusargs("TWO_RANKS");
  cfg                   = ddr4_3200();
  cfg.two_ranks         = split;
  cfg.check_refresh     = 1;
  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.page_policy1 = 0;
  start(cfg, settings);

  // Twenty refresh intervals at one line per cycle. Up to eight refreshes
  // per rank can be postponed past the end, so at least twelve are paid.
  if (!$value$plusargs("INTERVALS=%d", intervals)) intervals = 20;
  lines = intervals * cfg.refi / 8;
  base  = random_region(2 * ((lines + 2047) / 2048 + 1) * 32 + 64) & ~30'hFFF;
  for (int s = 0; s < 2; s++)
    for (int k = 0; k < lines; k++) place_line(stream_line(base, s, k, lines, split));

  foreach (master[p]) master[p].set_pace(0, 100);
  u_mon.clear();
  u_phy.clear_counters();
  issued = '{0, 0};
  while (issued[0] < lines || issued[1] < lines) begin
    for (int s = 0; s < 2; s++) begin
      if (issued[s] < lines && master[s].outstanding() < 24) begin
        master[s].submit(line_txn(1'b0, stream_line(base, s, issued[s], lines, split), '0, '1, 8'(s)
                         ));
        issued[s]++;
      end
    end
    @(posedge clk);
  end
  wait_idle();

  occupancy = u_mon.occupancy();
  span      = u_mon.data_last - u_mon.data_first + 1;
  intervals = int'(4 * span / cfg.refi);
  for (int r = 0; r < 2; r++) refreshes[r] = u_phy.cmd_count(r, CmdRef);
  layout = split ? "one stream per rank" : "both streams in rank 0";
  $display(
      "MEASURE sequential read data-bus occupancy %0.1f%% over %0d cycles (%0d refresh intervals), %s (target 90%%)",
      occupancy, span, intervals, layout);
  $display("MEASURE REF commands during the run: rank 0 %0d, rank 1 %0d", refreshes[0],
           refreshes[1]);
  if (intervals < 4)
    tb_log::error($sformatf("run spans %0d refresh intervals, fewer than four", intervals));
  for (int r = 0; r < (split ? 2 : 1); r++)
    if (refreshes[r] < intervals - 9)
      tb_log::error($sformatf("rank %0d took %0d REF in %0d intervals", r, refreshes[r], intervals
                    ));
  if (occupancy < 90.0)
    tb_log::error($sformatf("sequential occupancy %0.1f%% below 90%%", occupancy));
endtask

// =============================================================================
// urgent_bound
// =============================================================================

// A read is left out of the bound when a REF of its rank falls between its
// AR and its last R, or blocks the rank during that time
function automatic bit during_refresh(tb_axi_txn txn, longint refresh_at[$]);
  foreach (refresh_at[i])
  if (refresh_at[i] <= txn.t_done && refresh_at[i] + model.rfc_cycles >= txn.t_addr) return 1'b1;
  return 1'b0;
endfunction

// Data-bus share that random page misses to one rank can reach. Every burst
// needs its own ACT, and ACTs sit on one phase, so tFAW rounds up to whole
// cycles. A REF takes the rank for tRFC in every tREFI.
function automatic real miss_ceiling(tb_dram_cfg_t cfg);
  int  faw_cycles;
  int  rrd_cycles;
  int  bank_cycles;
  real share;
  faw_cycles  = (cfg.faw + 3) / 4;
  rrd_cycles  = (cfg.rrd_s + 3) / 4;
  bank_cycles = (cfg.rcd + cfg.cwl + cfg.al + cfg.pl + 4 + cfg.wr + cfg.rp + 3) / 4;
  share       = 4.0 / real'(faw_cycles);
  if (1.0 / real'(rrd_cycles) < share) share = 1.0 / real'(rrd_cycles);
  if (16.0 / real'(bank_cycles) < share) share = 16.0 / real'(bank_cycles);
  return 100.0 * share * (1.0 - real'(cfg.rfc1) / real'(cfg.refi));
endfunction

// One-line writes of random lines, one new write per port and cycle
task automatic offer_writes(int writes_open);
  tb_axi_txn txn;
  for (int p = 0; p < 3; p++) begin
    if (master[p].outstanding() < writes_open) begin
      txn = line_txn(1'b1, random_line(), rng.bits512(), '1, 8'(p));
      txn.build_segments();
      if (!model.write_blocked(txn)) master[p].submit(txn);
    end
  end
endtask

// Share of offered W beats that the write ports saw refused
function automatic real w_refused_share();
  longint offered;
  longint refused;
  offered = 0;
  refused = 0;
  for (int p = 0; p < 3; p++) begin
    offered += master[p].w_offered;
    refused += master[p].w_refused;
  end
  return offered == 0 ? 0.0 : 100.0 * real'(refused) / real'(offered);
endfunction

task automatic test_urgent_bound();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit                  open_page;
  string               policy_name;
  bit           [29:0] line;
  tb_axi_txn           txn;
  tb_axi_txn           urgent          [$];
  longint              refresh_at      [$];
  int                  cycles;
  int                  alone_cycles;
  int                  writes_open;
  int                  reads_open;
  int                  excluded;
  int                  counted;
  int                  over;
  longint              latency;
  longint              worst;
  longint              data_start;
  real                 refused_alone;
  real                 refused_loaded;
  real                 ceiling;
  real                 occupancy_floor;
  real                 alone;
  real                 loaded;
  bit           [31:0] urgent_cas;

  open_page               = $test$plusargs("OPEN_PAGE");
  policy_name             = open_page ? "open" : "closed";
  cfg                     = ddr4_3200();
  cfg.check_refresh       = 1;
  settings                = ctrl_defaults();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 3;
  settings.page_policy0   = open_page ? 0 : 1;
  start(cfg, settings);

  // Write load
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 12 * cfg.refi / 4;
  if (!$value$plusargs("ALONE=%d", alone_cycles)) alone_cycles = cfg.refi / 4;
  if (!$value$plusargs("WRITES_OPEN=%d", writes_open)) writes_open = 64;
  if (!$value$plusargs("READS_OPEN=%d", reads_open)) reads_open = 4;
  ceiling         = miss_ceiling(cfg);
  occupancy_floor = 0.85 * ceiling;
  foreach (master[p]) begin
    master[p].set_pace(0, 100);
    master[p].aw_late = 0;
  end

  // Writes alone, to show that they fill the bus
  u_mon.log_cmds.delete();
  u_mon.log_on = 1'b1;
  foreach (master[p]) master[p].clear_load();
  data_start = u_mon.data_cycles;
  for (int cycle = 0; cycle < alone_cycles; cycle++) begin
    offer_writes(writes_open);
    @(posedge clk);
  end
  alone         = 100.0 * real'(u_mon.data_cycles - data_start) / real'(alone_cycles);
  refused_alone = w_refused_share();

  foreach (master[p]) master[p].clear_load();
  data_start = u_mon.data_cycles;

  // Urgent reads of random lines of the rank on port 3
  for (int cycle = 0; cycle < cycles; cycle++) begin
    offer_writes(writes_open);
    if (master[3].outstanding() < reads_open) begin
      line = random_line();
      if (!model.known(line) && !model.owners.exists(line)) place_line(line);
      txn = line_txn(1'b0, line, '0, '1, 8'(rng.below(4)));
      urgent.push_back(txn);
      master[3].submit(txn);
    end
    @(posedge clk);
  end
  loaded         = 100.0 * real'(u_mon.data_cycles - data_start) / real'(cycles);
  refused_loaded = w_refused_share();
  wait_idle();
  u_mon.log_on = 1'b0;

  // Bound outside refresh
  foreach (u_mon.log_cmds[i])
    if (u_mon.log_cmds[i].cmd.kind == CmdRef) refresh_at.push_back(u_mon.log_cmds[i].cycle);
  excluded = 0;
  counted  = 0;
  over     = 0;
  worst    = 0;
  foreach (urgent[i]) begin
    if (!urgent[i].done) continue;
    if (during_refresh(urgent[i], refresh_at)) begin
      excluded++;
      continue;
    end
    latency = urgent[i].t_done - urgent[i].t_addr;
    counted++;
    if (latency > worst) worst = latency;
    if (latency > 128) begin
      over++;
      if (over <= 4)
        tb_log::error($sformatf(
                      "urgent read took %0d cycles from AR to last R, bound 128: %s",
                      latency,
                      urgent[i].text()
                      ));
    end
  end

  $display(
      "MEASURE urgent read AR to last R: max %0d cycles over %0d reads, %0d over 128 (%s page policy)",
      worst, counted, over, policy_name);
  $display("MEASURE urgent reads overlapping a REF of their rank, left out: %0d of %0d (%0d REF)",
           excluded, urgent.size(), refresh_at.size());
  $display(
      "MEASURE data-bus occupancy: writes alone %0.1f%% over %0d cycles, with urgent reads %0.1f%% over %0d cycles (ceiling %0.1f%%, floor %0.1f%%)",
      alone, alone_cycles, loaded, cycles, ceiling, occupancy_floor);
  $display(
      "MEASURE W beats refused by WREADY on ports 0 to 2: %0.1f%% alone, %0.1f%% with urgent reads",
      refused_alone, refused_loaded);
  read_event(EvtUrgent, urgent_cas);
  $display("RESULT EVT7 urgent CAS %0d", urgent_cas);
  if (counted == 0) tb_log::error("no urgent read completed outside a refresh");
  if (refresh_at.size() == 0) tb_log::error("no REF during the run");
  if (alone < occupancy_floor)
    tb_log::error(
        $sformatf(
        "write load alone fills %0.1f%% of the data bus, floor %0.1f%%", alone, occupancy_floor));
endtask

// =============================================================================
// rand_bw
// =============================================================================

task automatic test_rand_bw();
  /*verilator no_inline_task*/
  tb_dram_cfg_t         cfg;
  bit            [29:0] pages     [$];
  tb_ideal_sched        ideal;
  real                  occupancy;
  real                  target;
  int                   bursts;

  cfg           = ddr4_3200();
  cfg.two_ranks = 1;
  start(cfg, ctrl_defaults());
  pick_pages(96, pages);
  fill_pages(pages, 16);
  wait_quiet(300);
  foreach (pages[i]) traffic.add_page(pages[i]);

  // One-line bursts, two reads for every write
  traffic.full_pct   = 100;
  traffic.max_beats  = 2;
  traffic.write_pct  = 33;
  traffic.decerr_pct = 0;
  foreach (master[p]) master[p].set_pace(0, 100);
  if (!$value$plusargs("BURSTS=%d", bursts)) bursts = 1500;

  u_mon.clear();
  model.trace.delete();
  model.trace_on = 1'b1;
  run_random(4'b1111, bursts, 32);
  model.trace_on = 1'b0;

  occupancy      = u_mon.occupancy();
  ideal          = new(dram_cfg);
  target         = ideal.run(model.trace);
  $display(
      "MEASURE random data-bus occupancy %0.1f%%, ideal scheduler %0.1f%%, ratio %0.1f%% (target 85%%)",
      occupancy, target, 100.0 * occupancy / target);
  $display(
      "MEASURE ideal schedule of %0d requests: %0d cycles, %0d turnarounds, %0d ACT, %0d REF, policy %0d",
      model.trace.size(), ideal.span, ideal.switches, ideal.acts, ideal.refs, ideal.policy);
  if (occupancy > target)
    tb_log::error($sformatf(
                  "controller occupancy %0.1f%% above the ideal scheduler %0.1f%% on the same trace",
                  occupancy,
                  target
                  ));
  if (occupancy < 0.85 * target)
    tb_log::error($sformatf(
                  "random occupancy %0.1f%% below 85%% of the ideal %0.1f%%", occupancy, target));
endtask
