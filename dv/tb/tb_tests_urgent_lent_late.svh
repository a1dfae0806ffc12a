// =============================================================================
// tb_tests_urgent_lent_late.svh : late lent lines against younger urgent reads
// =============================================================================

localparam int LateLendPort = 1;
localparam int LateRegion = 64;

bit late_load_on;
bit [29:0] late_region;
int late_tail;
int late_port0_open;
int late_holders;
int late_rows;
tb_axi_txn late_port0_reads[$];

// =============================================================================
// Port loads
// =============================================================================

// Port 0 is the urgent port. Its one-line reads go to other rows of the
// banks that hold the last lines of the current long read.
task automatic late_port0_load();
  bit [29:0] line;
  tb_axi_txn txn;
  while (late_load_on) begin
    if (master[0].outstanding() < late_port0_open) begin
      line = late_row(late_region, 1 + rng.below(late_rows)) +
          30'(LateRegion - late_tail + rng.below(late_tail));
      txn = line_txn(1'b0, line, '0, '1, 8'(rng.below(4)));
      master[0].submit(txn);
      late_port0_reads.push_back(txn);
    end
    @(posedge clk);
  end
endtask

// Row of the same banks, count rows further on
function automatic bit [29:0] late_row(bit [29:0] page, int count);
  longint step;
  step = longint'(count) * (longint'(next_row_page(page)) - longint'(page));
  if (longint'(page) + step < 0 || longint'(page) + step >= longint'(map.capacity_lines()))
    step = -step;
  return 30'(longint'(page) + step);
endfunction

// Normal reads of 4 to 8 lines on ports 2 and 3 keep the read queue busy
task automatic late_normal_load(bit [29:0] pages[$], int max_open);
  bit [29:0] page;
  int        lines;
  while (late_load_on) begin
    for (int p = 2; p < NumPorts; p++) begin
      if (master[p].outstanding() >= max_open) continue;
      lines = rng.range(4, 8);
      page  = pages[rng.below(pages.size())];
      master[p].submit(
          qos_read(page + 30'(rng.below(65 - lines)), lines, 8'(rng.range(1, 6)), 4'(rng.below(12))
          ));
    end
    @(posedge clk);
  end
endtask

// =============================================================================
// One round
// =============================================================================

// Lines of a read that have not yet sent their first R beat
function automatic int late_lines_waiting(tb_axi_txn txn);
  return txn.lines() - (txn.rdata.size() + 1) / 2;
endfunction

// Normal reads of other IDs on port 1 take its normal line budget, then
// normal reads of ID 0 go to the ends of regions in two banks, and once the
// first lines of the last are in, a one-line urgent read of ID 0 lends them
// the class
task automatic late_round(bit [29:0] regions[$], bit [29:0] others[$], bit [29:0] loads[$],
                          int long_lines, int long_count, ref tb_axi_txn urgent[$], ref int held,
                          ref int younger);
  bit        [29:0] region;
  tb_axi_txn        holders   [$];
  tb_axi_txn        long_reads[$];
  tb_axi_txn        long_read;
  tb_axi_txn        txn;
  int               pick;

  for (int k = 0; k < late_holders; k++) begin
    txn = qos_read(loads[rng.below(loads.size())] + 30'(8 * rng.below(8)), 8, 8'(k + 1), QosNormal);
    holders.push_back(txn);
    master[LateLendPort].submit(txn);
  end

  pick = rng.below(regions.size());
  for (int k = 0; k < long_count; k++) begin
    region      = regions[(pick+k)%regions.size()];
    late_region = region;
    long_read   = qos_read(region + 30'(LateRegion - long_lines), long_lines, 8'h0, QosNormal);
    long_reads.push_back(long_read);
    master[LateLendPort].submit(long_read);
  end
  while (long_read.t_entry < 0) @(posedge clk);
  wait_cycles(rng.range(4, 40));

  txn = qos_read(others[rng.below(others.size())] + 30'(rng.below(64)), 1, 8'h0, QosUrgent);
  urgent.push_back(txn);
  master[LateLendPort].submit(txn);
  while (txn.t_entry < 0) @(posedge clk);

  // The long read must still have most of its lines to send at the entry
  if (!long_read.done && late_lines_waiting(long_read) >= long_lines / 2) held++;

  foreach (holders[k]) wait_txn(holders[k]);
  foreach (long_reads[k]) wait_txn(long_reads[k]);
  wait_txn(txn);

  // Port 0 reads that arrived after the urgent entry and ended before the long read
  foreach (late_port0_reads[i])
    if (late_port0_reads[i].t_addr > txn.t_entry && late_port0_reads[i].done &&
      late_port0_reads[i].t_done < long_read.t_done)
      younger++;
  late_port0_reads.delete();
  wait_cycles(rng.range(0, 60));
endtask

// =============================================================================
// urgent_lent_late
// =============================================================================

task automatic test_urgent_lent_late();
  /*verilator no_inline_task*/
  tb_ctrl_t         settings;
  bit        [29:0] regions    [$];
  bit        [29:0] others     [$];
  bit        [29:0] loads      [$];
  bit        [29:0] fills      [$];
  bit        [29:0] region;
  bit               seen;
  tb_axi_txn        urgent     [$];
  int               rounds;
  int               long_lines;
  int               long_count;
  int               load_open;
  int               held;
  int               younger;
  int               over;
  longint           counted;
  longint           margin;
  longint           least;
  tb_axi_txn        worst;

  max_cycles              = 600_000;
  settings                = qos_settings();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 0;
  start(ddr4_3200(), settings);
  if (!model.urgent_checked) tb_log::error("the urgent bound is not checked with these settings");
  model.older_checked = 1'b1;

  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 24;
  if (!$value$plusargs("LONG_LINES=%d", long_lines)) long_lines = 64;
  if (!$value$plusargs("LONG_READS=%d", long_count)) long_count = 2;
  if (!$value$plusargs("TAIL=%d", late_tail)) late_tail = 16;
  if (!$value$plusargs("PORT0_OPEN=%d", late_port0_open)) late_port0_open = 4;
  if (!$value$plusargs("LOAD_OPEN=%d", load_open)) load_open = 8;
  if (!$value$plusargs("HOLDERS=%d", late_holders)) late_holders = 0;
  if (!$value$plusargs("PORT0_ROWS=%d", late_rows)) late_rows = 1;
  if (long_lines < 16 || long_lines > LateRegion || late_tail < 1 || late_tail > long_lines ||
      long_count < 1 || long_count > 2 || late_holders < 0 || late_holders > 6 ||
      late_rows < 1 || late_rows > 4)
    tb_log::error($sformatf("bad LONG_LINES %0d or TAIL %0d", long_lines, late_tail));
  $display(
      "CONFIG %0d long reads of %0d lines, port 0 on the banks of the last %0d lines, %0d open",
      long_count, long_lines, late_tail, late_port0_open);

  // A region of 64 lines holds one row of bank 0 or 1 in every bank group.
  // Port 0 reads another row of the same banks, the urgent reads of port 1
  // use bank 2 and ports 2 and 3 bank 3.
  while (regions.size() < 6) begin
    region = (random_page() & ~30'(LateRegion - 1) & ~30'h600) | (30'(regions.size() % 2) << 9);
    seen   = 1'b0;
    foreach (regions[k])
    for (int row = 0; row <= 4; row++) if (late_row(regions[k], row) == region) seen = 1'b1;
    if (!seen) regions.push_back(region);
  end
  foreach (regions[k]) begin
    fills.push_back(regions[k]);
    for (int row = 1; row <= late_rows; row++) fills.push_back(late_row(regions[k], row));
    if (k < 3) others.push_back((regions[k] & ~30'h600) | 30'h400);
    else loads.push_back(regions[k] | 30'h600);
  end
  foreach (others[k]) fills.push_back(others[k]);
  foreach (loads[k]) fills.push_back(loads[k]);
  fill_pages(fills);
  foreach (master[p]) begin
    master[p].set_pace(0, 100);
    master[p].aw_late = 0;
  end
  wait_quiet(200);

  // Directed rounds under the urgent port and the normal load
  u_mon.clear_use();
  late_region  = regions[0];
  late_load_on = 1'b1;
  fork
    late_port0_load();
    late_normal_load(loads, load_open);
  join_none
  wait_cycles(200);
  held    = 0;
  younger = 0;
  for (int round = 0; round < rounds; round++)
    late_round(regions, others, loads, long_lines, long_count, urgent, held, younger);
  late_load_on = 1'b0;
  wait_cycles(2);
  wait_idle();

  // Margins of the directed urgent reads
  least = 1 << 30;
  over  = 0;
  foreach (urgent[i]) begin
    if (!urgent[i].done || urgent[i].bound < 0) continue;
    counted = urgent[i].t_done - urgent[i].t_entry - (urgent[i].stall_done - urgent[i].stall_mark);
    margin  = urgent[i].bound - counted;
    if (margin < 0) over++;
    if (margin < least) begin
      least = margin;
      worst = urgent[i];
    end
  end
  if (worst == null) begin
    tb_log::error("no directed urgent read was checked");
  end else begin
    counted = worst.t_done - worst.t_entry - (worst.stall_done - worst.stall_mark);
    $display(
        "MEASURE urgent_lent_late directed urgent reads: %0d of %0d over their bound, worst margin %0d cycles (%0d from entry against %0d, B_old %0d, B_U %0d, B_R %0d, L_U %0d)",
        over, urgent.size(), least, counted, worst.bound, worst.beats_old, worst.beats_urgent,
        worst.beats_r_line, worst.lines_urgent);
  end
  $display(
      "MEASURE urgent_lent_late older reads of urgent IDs: max %0d cycles from the urgent entry",
      model.older_worst);
  $display(
      "MEASURE urgent_lent_late all urgent reads: max %0d cycles over %0d reads, least margin %0d",
      model.max_urgent_latency, model.urgent_reads, model.min_urgent_margin);
  $display(
      "MEASURE urgent_lent_late setup: long read half unsent at the urgent entry in %0d of %0d rounds, %0d younger port 0 reads done before the long read",
      held, rounds, younger);
  report_dfi_use("urgent_lent_late");

  // The case must have formed
  if (held < (rounds + 1) / 2)
    tb_log::error($sformatf(
                  "the long read was half unsent at the urgent entry in only %0d rounds", held));
  if (younger == 0) tb_log::error("no younger port 0 read ended ahead of a long read");
  if (!model.coverage.exists("older read held to the urgent bound"))
    tb_log::error("no older read of an urgent ID was checked");
endtask
