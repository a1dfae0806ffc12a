// =============================================================================
// tb_tests_basic.svh : smoke, idle latency, random traffic and bursts
// =============================================================================

// =============================================================================
// smoke
// =============================================================================

task automatic test_smoke();
  /*verilator no_inline_task*/
  tb_reg_t    regs[$];
  bit [31:0]  data;
  bit [29:0]  pages[$];
  bit [29:0]  line;
  tb_axi_txn  txn;

  start(ddr4_3200(), ctrl_defaults());

  // Register port rules
  reg_expect(RegId, IdValue, "ID");
  reg_read(12'h00C, data, 1'b1);
  if (data != 0) tb_log::error("unmapped offset does not read zero");
  reg_read(12'h012, data, 1'b1);
  if (data != 0) tb_log::error("unaligned offset does not read zero");
  reg_image(dram_cfg, ctrl, regs);
  reg_write(regs[0].offset, ~regs[0].value, 1'b1);
  reg_expect(regs[0].offset, regs[0].value, "locked register after a write");

  // One line written and read back on port 0
  master[0].set_pace(0, 100);
  pick_pages(1, pages);
  line = pages[0] + 30'(rng.below(64));
  txn  = line_txn(1'b1, line, rng.bits512());
  run_txn(0, txn);
  txn = line_txn(1'b0, line);
  run_txn(0, txn);
  wait_in_dram(line);
endtask

// =============================================================================
// idle_latency
// =============================================================================

// Cycles from the AR handshake to the RD on the DFI, and from the DFI cycle
// with the read data to the first R beat
task automatic measure_read(bit [29:0] line, output longint issue, output longint back);
  tb_axi_txn txn;
  tb_daddr_t where;
  longint    rd_cycle;
  longint    data_cycle;

  where = map.decode(line);
  u_mon.log_cmds.delete();
  u_mon.log_rd_valid.delete();
  u_mon.log_on = 1'b1;
  txn          = line_txn(1'b0, line);
  run_txn(0, txn);
  wait_cycles(2);
  u_mon.log_on = 1'b0;

  rd_cycle = -1;
  foreach (u_mon.log_cmds[i]) begin
    if (rd_cycle < 0 && is_read(u_mon.log_cmds[i].cmd.kind)) begin
      rd_cycle = u_mon.log_cmds[i].cycle;
      if (u_mon.log_cmds[i].cmd.bg != where.bg || u_mon.log_cmds[i].cmd.ba != where.ba ||
          u_mon.log_cmds[i].cmd.col != 8 * where.col)
        tb_log::error(
            $sformatf(
            "RD on the DFI is %s, expected %s", cmd_text(u_mon.log_cmds[i].cmd), map.text(line)));
    end
  end
  data_cycle = -1;
  foreach (u_mon.log_rd_valid[i])
    if (u_mon.log_rd_valid[i] < txn.rcycle[0]) data_cycle = u_mon.log_rd_valid[i];

  if (rd_cycle < 0 || data_cycle < 0) begin
    tb_log::error($sformatf("no RD or no read data on the DFI for %s", map.text(line)));
    issue = -1;
    back  = -1;
    return;
  end
  issue = rd_cycle - txn.t_addr;
  back  = txn.rcycle[0] - data_cycle;
endtask

task automatic test_idle_latency();
  /*verilator no_inline_task*/
  tb_ctrl_t         settings;
  bit        [29:0] pages        [$];
  bit        [29:0] lines        [4];
  longint           issue;
  longint           back;
  longint           closed_issue;
  longint           hit_issue;
  longint           worst_back;
  int               act_to_cas;
  tb_axi_txn        txn;

  settings = ctrl_defaults();
  start(ddr4_3200(), settings);
  act_to_cas = (dram_cfg.rcd - dram_cfg.al + dram_cfg.act_phase - dram_cfg.rd_phase + 3) / 4;
  foreach (master[p]) master[p].set_pace(0, 100);

  // Four lines of one row, so one bank
  pick_pages(1, pages);
  for (int k = 0; k < 4; k++) lines[k] = pages[0] + 30'(4 * k);
  foreach (lines[k]) begin
    txn = line_txn(1'b1, lines[k], rng.bits512());
    run_txn(0, txn);
  end
  wait_quiet(300);

  // Closed page policy leaves the bank closed
  worst_back = 0;
  measure_read(lines[0], closed_issue, back);
  if (back > worst_back) worst_back = back;
  $display("MEASURE closed-bank read, closed policy: AR to RD %0d cycles (limit %0d)",
           closed_issue, 4 + act_to_cas);
  if (closed_issue > 4 + act_to_cas)
    tb_log::error(
        $sformatf(
        "closed-bank read took %0d cycles to its RD, limit %0d", closed_issue, 4 + act_to_cas));

  // Open page policy, first read opens the row and the others hit it
  settings.page_policy0 = 0;
  reg_write(RegPage, {16'(settings.page_timer), 12'h0, 2'(settings.page_policy1), 2'b00});
  wait_quiet(50);
  measure_read(lines[1], issue, back);
  if (back > worst_back) worst_back = back;
  $display("MEASURE closed-bank read, open policy: AR to RD %0d cycles (limit %0d)", issue,
           4 + act_to_cas);
  if (issue > 4 + act_to_cas)
    tb_log::error($sformatf(
                  "closed-bank read took %0d cycles to its RD, limit %0d", issue, 4 + act_to_cas));
  if (issue > closed_issue) closed_issue = issue;

  hit_issue = 0;
  for (int k = 2; k < 4; k++) begin
    wait_quiet(50);
    measure_read(lines[k], issue, back);
    if (back > worst_back) worst_back = back;
    if (issue > hit_issue) hit_issue = issue;
  end
  wait_quiet(50);
  measure_read(lines[0], issue, back);
  if (back > worst_back) worst_back = back;
  if (issue > hit_issue) hit_issue = issue;

  $display("MEASURE page-hit read: AR to RD %0d cycles (limit 4)", hit_issue);
  $display("MEASURE read return: last DFI data to first R beat %0d cycles (limit 3)", worst_back);
  $display("MEASURE closed-bank penalty %0d cycles (limit %0d)", closed_issue - hit_issue,
           act_to_cas);
  if (hit_issue > 4 || hit_issue < 0)
    tb_log::error($sformatf("page-hit read took %0d cycles to its RD, limit 4", hit_issue));
  if (worst_back > 3 || worst_back < 0)
    tb_log::error($sformatf("read data took %0d cycles to the R channel, limit 3", worst_back));
  if (closed_issue - hit_issue > act_to_cas)
    tb_log::error($sformatf(
                  "closed bank adds %0d cycles, limit %0d", closed_issue - hit_issue, act_to_cas));
endtask

// =============================================================================
// rand_1port and rand_4port
// =============================================================================

task automatic test_random(bit [NumPorts-1:0] ports, int bursts);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages    [$];
  int                  count;
  bit                  stress;

  stress                = $test$plusargs("STRESS");
  cfg                   = ddr4_3200();
  settings              = ctrl_defaults();
  settings.page_policy0 = seed % 3;
  settings.bank_hash    = (seed / 3) % 2;
  cfg.wr_dbi            = (seed / 2) % 2;
  if (seed % 5 == 3) begin
    cfg = with_rd_dbi(cfg);
    free_phases(cfg);
  end
  if ($value$plusargs("BURSTS=%d", count)) bursts = count;
  if ($test$plusargs("TWO_RANKS")) cfg.two_ranks = 1;
  settings.page_policy1 = settings.page_policy0;
  $display("CONFIG page policy %0d, bank hash %0d, write DBI %0d, read DBI %0d, ranks %0d",
           settings.page_policy0, settings.bank_hash, cfg.wr_dbi, cfg.rd_dbi, 1 + cfg.two_ranks);
  start(cfg, settings);

  // Small pool for line reuse, two pages share banks for row misses
  pick_pages(stress ? 1 : 4, pages);
  pages.push_back(next_row_page(pages[0]));
  if (!stress) pages.push_back(next_row_page(pages[1]));
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);

  // Partial writes under drain pressure keep the merge path busy
  if (stress) begin
    traffic.write_pct   = 60;
    traffic.partial_pct = 80;
    traffic.full_pct    = 20;
  end
  random_pace(40, 30);
  run_random(ports, bursts, stress ? 16 : 8);
  report_events();
endtask

// =============================================================================
// bursts
// =============================================================================

task automatic burst_pair(int port, bit [35:0] addr, int len, int size, tb_burst_e burst,
                          bit partial);
  tb_axi_txn txn;
  txn = burst_txn(1'b1, addr, len, size, burst, partial);
  run_txn(port, txn);
  txn = burst_txn(1'b0, addr, len, size, burst);
  run_txn((port + 1) % NumPorts, txn);
endtask

task automatic test_bursts();
  /*verilator no_inline_task*/
  bit [29:0] pages  [$];
  bit [35:0] base;
  int        port;
  int        offset;
  int        nb;
  int        lens   [4] = '{2, 4, 8, 16};

  start(ddr4_3200(), ctrl_defaults());
  pick_pages(4, pages);
  fill_pages(pages);
  random_pace(30, 50);
  foreach (master[p]) master[p].aw_late = 100;
  port = 0;

  // WRAP at every length, full and narrow
  foreach (lens[k]) begin
    for (int size = 0; size <= 5; size++) begin
      nb     = 1 << size;
      offset = rng.range(0, 4095) & ~(nb - 1);
      base   = {pages[0], 6'h0} + 36'(offset);
      burst_pair(port, base, lens[k], size, BurstWrap, rng.chance(50));
      port = (port + 1) % NumPorts;
    end
  end

  // FIXED, aligned and unaligned
  for (int size = 0; size <= 5; size++) begin
    nb = 1 << size;
    foreach (lens[k]) begin
      offset = rng.range(0, 4095 - nb);
      if (k % 2 == 0) offset &= ~(nb - 1);
      base = {pages[1], 6'h0} + 36'(offset);
      burst_pair(port, base, lens[k] + 1, size, BurstFixed, rng.chance(50));
      port = (port + 1) % NumPorts;
    end
  end

  // INCR narrow and unaligned
  for (int size = 0; size <= 5; size++) begin
    nb = 1 << size;
    for (int n = 1; n <= 33; n += 8) begin
      offset = rng.range(0, 2047);
      base   = {pages[2], 6'h0} + 36'(offset);
      burst_pair(port, base, n, size, BurstIncr, rng.chance(50));
      port = (port + 1) % NumPorts;
    end
  end

  // Longest bursts inside one 4 KB page
  burst_pair(0, {pages[3], 6'h0}, 256, 4, BurstIncr, 1'b0);
  burst_pair(1, {pages[3], 6'h0} + 36'd2048, 256, 3, BurstIncr, 1'b1);
  burst_pair(2, {pages[3], 6'h0}, 128, 5, BurstIncr, 1'b0);
  burst_pair(3, {pages[3], 6'h0} + 36'd77, 256, 0, BurstFixed, 1'b1);
  burst_pair(0, {pages[3], 6'h0} + 36'd13, 255, 4, BurstIncr, 1'b1);

  foreach (master[p])
    $display("RESULT port %0d: %0d writes with W before AW", p, master[p].w_first);
endtask
