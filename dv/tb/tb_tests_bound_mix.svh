// =============================================================================
// tb_tests_bound_mix.svh : normal read and write bounds without urgent load
// =============================================================================

// =============================================================================
// Common steps
// =============================================================================

int mix_long_reads;
int mix_long_writes;
int mix_stream_reads;

// No urgent class at all. The ages are drawn per seed unless +RESET_AGES.
function automatic tb_ctrl_t bound_mix_settings();
  tb_ctrl_t settings;
  settings              = ctrl_defaults();
  settings.page_policy0 = seed % 3;
  settings.page_policy1 = settings.page_policy0;
  if (!$test$plusargs("RESET_AGES")) begin
    settings.age_write = rng.range(16, 300);
    settings.age_read  = rng.range(16, 200);
    settings.drain_min = rng.range(4, 8);
  end
  $display("CONFIG page policy %0d, AGE read %0d write %0d, drain_min %0d", settings.page_policy0,
           settings.age_read, settings.age_write, settings.drain_min);
  return settings;
endfunction

// Whole-line INCR read of first to last lines inside one pool page
function automatic tb_axi_txn mix_read(int port, int first, int last, int ids);
  tb_axi_txn txn;
  int        lines;
  lines     = traffic.rng.range(first, last);
  txn       = new();
  txn.port  = port;
  txn.id    = 8'(traffic.rng.below(ids));
  txn.burst = BurstIncr;
  txn.size  = 3'd5;
  txn.len   = 2 * lines;
  txn.addr  = {traffic.pages[traffic.rng.below(traffic.pages.size())], 6'h0} +
      36'(64 * traffic.rng.range(0, 64 - lines));
  txn.build_segments();
  return txn;
endfunction

// Random burst of one direction, 5 to 64 whole lines in long_pct of the cases.
// A long write that overlaps an open write of another port is drawn again at
// another place, because most long writes overlap one while four ports write,
// and a short burst in its place would leave few long writes.
function automatic tb_axi_txn mix_burst(int port, bit write, int long_pct);
  tb_axi_txn txn;
  bit        long_draw;
  long_draw = traffic.rng.chance(long_pct);
  for (int attempt = 0; attempt < 8; attempt++) begin
    if (long_draw) begin
      txn = long_burst(port, write);
      if (!adopt_owner(txn)) continue;
      if (write) mix_long_writes++;
      else mix_long_reads++;
    end else begin
      txn = traffic.make(port, write);
      if (txn == null) continue;
    end
    txn.qos = 4'(traffic.rng.below(16));
    return txn;
  end
  return null;
endfunction

task automatic mix_report();
  report_bounds();
  $display("MEASURE mix: %0d long reads, %0d long writes, %0d short stream reads", mix_long_reads,
           mix_long_writes, mix_stream_reads);
endtask

// =============================================================================
// bound_mix_rand
// =============================================================================

// Four ports of random normal reads and writes with the short ages of the
// seed, random gaps and R and B backpressure. The model holds every read to
// the normal read bound and every write to the write bound.
task automatic test_bound_mix_rand();
  bit        [29:0] pages [$];
  tb_axi_txn        txn;
  int               cycles;

  max_cycles = 600_000;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 40_000;
  start(ddr4_3200(), bound_mix_settings());
  load_pool(8, pages);

  random_pace(40, 30);
  for (int cycle = 0; cycle < cycles; cycle++) begin
    foreach (master[p]) begin
      if (master[p].outstanding() >= 16) continue;
      txn = mix_burst(p, traffic.rng.chance(45), 15);
      if (txn != null) master[p].submit(txn);
    end
    @(posedge clk);
  end
  wait_idle();

  mix_report();
  if (model.reads_checked < 1000 || model.writes_checked < 500 || mix_long_reads < 50)
    tb_log::error($sformatf("load too light: %0d reads, %0d writes, %0d long reads",
                            model.reads_checked, model.writes_checked, mix_long_reads));
endtask

// =============================================================================
// bound_mix_backlog
// =============================================================================

// Port 0 keeps a backlog of 16- to 64-line reads over eight IDs (+BACKLOG
// bursts open, 16 by default) with random R backpressure, while ports 1 to 3
// stream one- and two-line reads with no gaps. Their demand alone exceeds
// the data bus, so the lines of port 0 wait in their port behind younger
// lines of the other ports unless aging serves them first. Every read is
// held to the normal read bound.
task automatic test_bound_mix_backlog(bit two_ranks);
  tb_dram_cfg_t        cfg;
  bit           [29:0] pages  [$];
  tb_axi_txn           txn;
  int                  cycles;
  int                  backlog;
  longint              margin;
  longint              worst;
  tb_axi_txn           backlog_reads [$];

  max_cycles = 600_000;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 40_000;
  if (!$value$plusargs("BACKLOG=%d", backlog)) backlog = 16;
  cfg           = ddr4_3200();
  cfg.two_ranks = two_ranks;
  start(cfg, bound_mix_settings());
  load_pool(8, pages);

  master[0].set_pace(0, rng.range(30, 100));
  for (int p = 1; p < NumPorts; p++) master[p].set_pace(0, rng.range(80, 100));
  for (int cycle = 0; cycle < cycles; cycle++) begin
    if (master[0].outstanding() < backlog) begin
      txn = mix_read(0, 16, 64, 8);
      master[0].submit(txn);
      backlog_reads.push_back(txn);
      mix_long_reads++;
    end
    for (int p = 1; p < NumPorts; p++) begin
      if (master[p].outstanding() >= 16) continue;
      master[p].submit(mix_read(p, 1, 2, 4));
      mix_stream_reads++;
    end
    @(posedge clk);
  end
  wait_idle();

  // Least margin of the backlog port, so a pass shows how close it came
  worst = 1 << 30;
  foreach (backlog_reads[i]) begin
    if (backlog_reads[i].bound < 0) continue;
    margin = backlog_reads[i].bound - (backlog_reads[i].t_done - backlog_reads[i].t_entry -
                                       (backlog_reads[i].stall_done - backlog_reads[i].stall_mark));
    if (margin < worst) worst = margin;
  end
  mix_report();
  $display("MEASURE backlog port: %0d reads, least margin %0d cycles", backlog_reads.size(), worst);
  if (backlog_reads.size() < 100 || mix_stream_reads < cycles / 4)
    tb_log::error($sformatf("load too light: %0d backlog reads, %0d stream reads",
                            backlog_reads.size(), mix_stream_reads));
endtask

// =============================================================================
// bound_mix_writes
// =============================================================================

// Seven bursts in ten are writes from any port, the reads come from port 1
// only, with random gaps and R and B backpressure. Reads meet the write
// drains, and writes meet the read mode held by port 1.
task automatic test_bound_mix_writes();
  bit        [29:0] pages [$];
  tb_axi_txn        txn;
  int               cycles;
  int               port;
  bit               write;

  max_cycles = 600_000;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 60_000;
  start(ddr4_3200(), bound_mix_settings());
  load_pool(8, pages);

  random_pace(40, 30);
  for (int cycle = 0; cycle < cycles; cycle++) begin
    for (int draw = 0; draw < 2; draw++) begin
      write = traffic.rng.chance(70);
      port  = write ? traffic.rng.below(NumPorts) : 1;
      if (master[port].outstanding() >= 16) continue;
      txn = mix_burst(port, write, 15);
      if (txn != null) master[port].submit(txn);
    end
    @(posedge clk);
  end
  wait_idle();

  mix_report();
  if (model.reads_checked < 300 || model.writes_checked < 1000 || mix_long_writes < 30)
    tb_log::error($sformatf("load too light: %0d reads, %0d writes, %0d long writes",
                            model.reads_checked, model.writes_checked, mix_long_writes));
endtask
