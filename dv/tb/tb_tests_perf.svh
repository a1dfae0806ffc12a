// =============================================================================
// tb_tests_perf.svh : tCCD_L, bandwidth and the urgent bound
// =============================================================================

// =============================================================================
// tccd_l_3200 and tccd_l_1600
// =============================================================================

task automatic test_tccd_l(bit slow);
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
// seq_bw
// =============================================================================

function automatic bit [29:0] random_region(int pages);
  longint unsigned capacity;
  capacity = map.capacity_lines();
  return 30'(((rng.next() & 64'h7FFF_FFFF_FFFF_FFFF) % (capacity - 64 * pages))) & ~30'h3F;
endfunction

task automatic test_seq_bw();
  tb_ctrl_t        settings;
  bit       [29:0] region    [2];
  bit       [29:0] fill      [$];
  int              issued    [2];
  int              lines;
  real             occupancy;

  settings = ctrl_defaults();
  settings.page_policy0 = 0;
  start(ddr4_3200(), settings);
  lines     = 1024;
  region[0] = random_region(lines / 64);
  region[1] = region[0] + 30'(lines);
  for (int k = 0; k < 2 * lines / 64; k++) fill.push_back(region[0] + 30'(64 * k));
  fill_pages(fill);
  wait_quiet(300);

  foreach (master[p]) master[p].set_pace(0, 100);
  u_mon.clear();
  issued[0] = 0;
  issued[1] = 0;
  while (issued[0] < lines || issued[1] < lines) begin
    for (int s = 0; s < 2; s++) begin
      if (issued[s] < lines && master[s].outstanding() < 24) begin
        master[s].submit(line_txn(1'b0, region[s] + 30'(issued[s]), '0, '1, 8'(s)));
        issued[s]++;
      end
    end
    @(posedge clk);
  end
  wait_idle();

  occupancy = u_mon.occupancy();
  $display("MEASURE sequential read data-bus occupancy %0.1f%% over %0d cycles (target 90%%)",
           occupancy, u_mon.data_last - u_mon.data_first + 1);
  if (occupancy < 90.0)
    tb_log::error($sformatf("sequential occupancy %0.1f%% below 90%%", occupancy));
endtask

// =============================================================================
// urgent_bound
// =============================================================================

task automatic test_urgent_bound();
  tb_ctrl_t        settings;
  bit       [29:0] read_pages [$];
  bit       [29:0] write_pages[$];
  bit       [29:0] line;
  int              cycles;
  int              k;

  settings = ctrl_defaults();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 3;
  start(ddr4_3200(), settings);
  pick_pages(4, read_pages);
  pick_pages(64, write_pages);
  fill_pages(read_pages);
  wait_quiet(200);

  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
  foreach (master[p]) master[p].set_pace(0, 100);

  // Three ports write random lines, each in its own share of the pages
  for (int cycle = 0; cycle < cycles; cycle++) begin
    for (int p = 0; p < 3; p++) begin
      if (master[p].outstanding() < 16) begin
        k    = 3 * rng.below(21) + p;
        line = write_pages[k] + 30'(rng.below(64));
        master[p].submit(line_txn(1'b1, line, rng.bits512(), '1, 8'(p)));
      end
    end
    if (master[3].outstanding() < 4) begin
      line = read_pages[rng.below(4)] + 30'(rng.below(64));
      master[3].submit(line_txn(1'b0, line, '0, '1, 8'(rng.below(4))));
    end
    @(posedge clk);
  end
  wait_idle();

  $display("MEASURE urgent read AR to last R: max %0d cycles over %0d reads (limit %0d)",
           model.max_urgent_latency, model.urgent_reads, model.urgent_bound);
  if (model.urgent_reads == 0) tb_log::error("no urgent read completed");
endtask

// =============================================================================
// rand_bw
// =============================================================================

task automatic test_rand_bw();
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
  if (occupancy < 0.85 * target)
    tb_log::error($sformatf(
                  "random occupancy %0.1f%% below 85%% of the ideal %0.1f%%", occupancy, target));
endtask
