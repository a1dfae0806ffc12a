// =============================================================================
// tb_tests_lend_hold.svh : lent reads behind normal work of their port
// =============================================================================

localparam int LendPort = 1;

bit lend_load_on;

// =============================================================================
// Common steps
// =============================================================================

task automatic lend_start(bit interleave_off, bit urgent_port, int page_count,
                          ref bit [29:0] pages[$]);
  tb_ctrl_t settings;
  max_cycles              = 800_000;
  settings                = qos_settings();
  settings.urgent_port_en = urgent_port;
  settings.urgent_port    = 0;
  settings.interleave_off = interleave_off ? (1 << LendPort) : 0;
  start(ddr4_3200(), settings);
  if (!model.urgent_checked) tb_log::error("the urgent bound is not checked with these settings");
  model.older_checked = 1'b1;

  pick_pages(page_count, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  traffic.id_count  = 8;
  traffic.max_beats = 4;
  traffic.long_pct  = 2;
  foreach (master[p]) begin
    master[p].set_pace(0, 100);
    master[p].aw_late = 0;
  end
endtask

function automatic tb_axi_txn lend_read(bit [29:0] pages[$], int lines, bit [7:0] id,
                                        bit [3:0] qos);
  bit [29:0] page;
  page = pages[rng.below(pages.size())];
  return qos_read(page + 30'(rng.below(65 - lines)), lines, id, qos);
endfunction

// Urgent port 0 with four one-line reads open, random traffic on ports 2 and 3
task automatic lend_urgent_load(bit [29:0] pages[$]);
  rob_hold_load_on = 1'b1;
  fork
    rob_hold_urgent_port(pages);
    rob_hold_random(4'b1100, 8);
  join_none
  wait_cycles(300);
endtask

// Normal reads of 4 to 8 lines over many rows, IDs 1 to 6
task automatic lend_normal_load(bit [NumPorts-1:0] ports, bit [29:0] pages[$], int max_open);
  int lines;
  while (lend_load_on) begin
    foreach (master[p]) begin
      if (ports[p] && master[p].outstanding() < max_open) begin
        lines = rng.range(4, 8);
        master[p].submit(lend_read(pages, lines, 8'(rng.range(1, 6)), QosNormal));
      end
    end
    @(posedge clk);
  end
endtask

task automatic lend_stop_load();
  rob_hold_load_on = 1'b0;
  lend_load_on     = 1'b0;
  wait_cycles(2);
  wait_idle();
endtask

task automatic lend_submit_urgent(bit [29:0] pages[$], bit [7:0] id, ref tb_axi_txn urgent[$]);
  tb_axi_txn txn;
  txn = lend_read(pages, 1, id, QosUrgent);
  urgent.push_back(txn);
  master[LendPort].submit(txn);
  while (txn.t_entry < 0 && !txn.dropped) @(posedge clk);
endtask

task automatic lend_wait_all(tb_axi_txn reads[$]);
  foreach (reads[k]) wait_txn(reads[k]);
endtask

// The model checks every bound. The counts here name the worst directed
// read, and a test whose setup never held when the urgent read entered fails.
function automatic void lend_report(string name, tb_axi_txn urgent[$], int held, string setup);
  longint latency;
  longint worst;
  longint worst_bound;
  int     over;
  worst       = 0;
  worst_bound = 0;
  over        = 0;
  foreach (urgent[i]) begin
    if (!urgent[i].done) continue;
    latency = urgent[i].t_done - urgent[i].t_entry - (urgent[i].stall_done - urgent[i].stall_mark);
    if (latency > worst) begin
      worst       = latency;
      worst_bound = urgent[i].bound;
    end
    if (latency > urgent[i].bound) over++;
  end
  $display(
      "MEASURE %s directed urgent reads: max %0d cycles from entry (bound %0d there), %0d of %0d over their bound",
      name, worst, worst_bound, over, urgent.size());
  $display("MEASURE %s older reads of urgent IDs: max %0d cycles from the urgent entry", name,
           model.older_worst);
  $display(
      "MEASURE %s all urgent reads: max %0d cycles over %0d reads, largest bound %0d, least margin %0d",
      name, model.max_urgent_latency, model.urgent_reads, model.max_urgent_bound,
      model.min_urgent_margin);
  $display("MEASURE %s setup: %s in %0d of %0d rounds", name, setup, held, urgent.size());
  report_dfi_use(name);
  if (held == 0)
    tb_log::error($sformatf("%s: the setup never held when the urgent read entered", name));
  if (!model.coverage.exists("older read held to the urgent bound"))
    tb_log::error("no older read of an urgent ID was checked");
endfunction

function automatic int lend_rounds();
  int rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
  return rounds;
endfunction

// =============================================================================
// lend_rob_long, lend_rob_long_ilo, lend_rob_two
// =============================================================================

// Normal reads of IDs 7 downwards, then normal reads of ID 0, then a one-line
// urgent read of ID 0 that lends its class to them
task automatic lend_rob_round(bit [29:0] pages[$], int holders[$], ref tb_axi_txn urgent[$],
                              ref int held);
  int        lent    [3] = '{2, 1, 32};
  tb_axi_txn others  [$];
  tb_axi_txn own     [$];
  tb_axi_txn txn;
  bit        holding;

  foreach (holders[k]) begin
    txn = lend_read(pages, holders[k], 8'(7 - k), QosNormal);
    others.push_back(txn);
    master[LendPort].submit(txn);
    while (txn.t_addr < 0) @(posedge clk);
    wait_cycles(rng.range(0, 8));
  end
  wait_cycles(rng.range(0, 24));

  foreach (lent[k]) begin
    txn = lend_read(pages, lent[k], 8'h0, QosNormal);
    own.push_back(txn);
    master[LendPort].submit(txn);
    while (txn.t_addr < 0) @(posedge clk);
    wait_cycles((k == 0) ? 3 : rng.range(10, 30));
  end

  wait_cycles(rng.range(20, 60));
  lend_submit_urgent(pages, 8'h0, urgent);

  // Every holder and the long read of ID 0 must still be open at the entry
  holding = !own[2].done;
  foreach (others[k]) if (others[k].done) holding = 1'b0;
  if (holding) held++;

  lend_wait_all(others);
  lend_wait_all(own);
  wait_txn(urgent[urgent.size()-1]);
endtask

task automatic test_lend_rob(string name, bit interleave_off, int holder_count);
  /*verilator no_inline_task*/
  bit        [29:0] pages  [$];
  tb_axi_txn        urgent [$];
  int               holders[$];
  int               held;

  lend_start(interleave_off, 1'b1, 8, pages);
  lend_urgent_load(pages);
  held = 0;
  for (int round = 0; round < lend_rounds(); round++) begin
    holders.delete();
    if (holder_count == 1) begin
      holders.push_back(64);
    end else begin
      holders.push_back(rng.range(16, 26));
      holders.push_back(rng.range(16, 26));
    end
    lend_rob_round(pages, holders, urgent, held);
  end
  lend_stop_load();
  lend_report(name, urgent, held, "normal reads of other IDs open at the urgent entry");
endtask

// =============================================================================
// lend_bursts_full
// =============================================================================

// With RREADY low, 28 normal bursts of IDs 0 to 6 take every burst entry of
// the normal class before a one-line urgent read of ID 0 or ID 7 arrives
task automatic lend_table_round(bit [29:0] pages[$], bit [7:0] urgent_id, ref tb_axi_txn urgent[$],
                                ref int held);
  tb_axi_txn normal[$];
  tb_axi_txn txn;
  int        open;

  master[LendPort].set_pace(0, 0);
  for (int k = 0; k < 28; k++) begin
    txn = lend_read(pages, rng.range(1, 3), 8'(k % 7), QosNormal);
    normal.push_back(txn);
    master[LendPort].submit(txn);
  end
  while (normal[27].t_entry < 0) @(posedge clk);
  wait_cycles(rng.range(50, 200));

  lend_submit_urgent(pages, urgent_id, urgent);
  open = 0;
  foreach (normal[k]) if (!normal[k].done) open++;
  if (open == 28) held++;
  wait_cycles(rng.range(0, 4));
  master[LendPort].set_pace(0, 100);

  lend_wait_all(normal);
  wait_txn(urgent[urgent.size()-1]);
endtask

task automatic test_lend_bursts_full();
  /*verilator no_inline_task*/
  bit        [29:0] pages [$];
  tb_axi_txn        urgent[$];
  int               held;

  lend_start(1'b0, 1'b1, 8, pages);
  lend_urgent_load(pages);
  held = 0;
  for (int round = 0; round < lend_rounds(); round++)
    lend_table_round(pages, (round % 3 == 2) ? 8'h7 : 8'h0, urgent, held);
  lend_stop_load();
  lend_report("lend_bursts_full", urgent, held, "28 normal bursts open at the urgent AR");
endtask

// =============================================================================
// lend_split_order
// =============================================================================

// Sixteen normal bursts of IDs 1 to 6 enter ahead of two normal bursts of
// ID 0, so the lines of ID 0 are last in the normal split order when the
// urgent read of ID 0 arrives
task automatic lend_split_round(bit [29:0] pages[$], ref tb_axi_txn urgent[$], ref int held);
  int        lent  [2] = '{4, 8};
  tb_axi_txn others[$];
  tb_axi_txn own   [$];
  tb_axi_txn txn;
  int        ahead;

  for (int k = 0; k < 16; k++) begin
    txn = lend_read(pages, rng.range(2, 6), 8'(rng.range(1, 6)), QosNormal);
    others.push_back(txn);
    master[LendPort].submit(txn);
  end
  foreach (lent[k]) begin
    txn = lend_read(pages, lent[k], 8'h0, QosNormal);
    own.push_back(txn);
    master[LendPort].submit(txn);
  end
  while (own[1].t_addr < 0) @(posedge clk);

  wait_cycles(rng.range(4, 40));
  lend_submit_urgent(pages, 8'h0, urgent);

  // Bursts ahead of ID 0 that had not started on R at the urgent entry
  ahead = 0;
  foreach (others[k]) if (others[k].rdata.size() == 0) ahead++;
  if (ahead >= 4 && !own[0].done) held++;

  lend_wait_all(others);
  lend_wait_all(own);
  wait_txn(urgent[urgent.size()-1]);
endtask

task automatic test_lend_split_order();
  /*verilator no_inline_task*/
  bit        [29:0] pages [$];
  tb_axi_txn        urgent[$];
  int               held;

  lend_start(1'b0, 1'b1, 8, pages);
  lend_urgent_load(pages);
  held = 0;
  for (int round = 0; round < lend_rounds(); round++) lend_split_round(pages, urgent, held);
  lend_stop_load();
  lend_report("lend_split_order", urgent, held,
              "four or more earlier bursts of other IDs not started on R at the urgent entry");
endtask

// =============================================================================
// lend_queue_full
// =============================================================================

function automatic int lend_lines_waiting(int skip);
  int lines;
  lines = 0;
  foreach (master[p]) begin
    if (p == skip) continue;
    foreach (master[p].read_queue[i])
    if (master[p].read_queue[i].t_entry >= 0 && master[p].read_queue[i].rdata.size() == 0)
      lines += master[p].read_queue[i].lines();
  end
  return lines;
endfunction

// Ports 0, 2 and 3 keep far more normal lines open than the read queue holds,
// spread over many rows, while port 1 opens normal reads of ID 0 and then a
// one-line urgent read of ID 0
task automatic lend_queue_round(bit [29:0] pages[$], ref tb_axi_txn urgent[$], ref int held,
                                ref int least);
  int        lent    [2] = '{1, 4};
  tb_axi_txn own     [$];
  tb_axi_txn txn;
  int        waiting;

  foreach (lent[k]) begin
    txn = lend_read(pages, lent[k], 8'h0, QosNormal);
    own.push_back(txn);
    master[LendPort].submit(txn);
    while (txn.t_addr < 0) @(posedge clk);
    wait_cycles(rng.range(2, 12));
  end

  wait_cycles(rng.range(2, 30));
  lend_submit_urgent(pages, 8'h0, urgent);
  waiting = lend_lines_waiting(LendPort);
  if (waiting < least) least = waiting;
  if (waiting >= 96 && !own[1].done) held++;

  lend_wait_all(own);
  wait_txn(urgent[urgent.size()-1]);
  wait_cycles(rng.range(0, 40));
endtask

task automatic test_lend_queue_full();
  /*verilator no_inline_task*/
  bit        [29:0] pages [$];
  tb_axi_txn        urgent[$];
  int               held;
  int               least;

  lend_start(1'b0, 1'b0, 48, pages);
  lend_load_on = 1'b1;
  fork
    lend_normal_load(4'b1101, pages, 24);
  join_none
  wait_cycles(2000);

  held  = 0;
  least = 1 << 30;
  for (int round = 0; round < lend_rounds(); round++) lend_queue_round(pages, urgent, held, least);
  lend_stop_load();
  $display(
      "MEASURE lend_queue_full normal lines of other ports open with no R beat at the urgent entry: least %0d",
      least);
  lend_report("lend_queue_full", urgent, held,
              "96 or more normal lines of other ports open with no R beat at the urgent entry");
endtask
