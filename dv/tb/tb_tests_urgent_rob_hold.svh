// =============================================================================
// tb_tests_urgent_rob_hold.svh : urgent read behind reorder-buffer holders
// =============================================================================

bit rob_hold_load_on;

// Port 0 is the urgent port and keeps four one-line reads open
task automatic rob_hold_urgent_port(bit [29:0] pages[$]);
  bit [29:0] line;
  while (rob_hold_load_on) begin
    if (master[0].outstanding() < 4) begin
      line = pages[rng.below(pages.size())] + 30'(rng.below(64));
      master[0].submit(line_txn(1'b0, line, '0, '1, 8'(rng.below(4))));
    end
    @(posedge clk);
  end
endtask

// One- and two-line bursts with a few long ones, 15% of them urgent by AxQOS
task automatic rob_hold_random(bit [NumPorts-1:0] ports, int max_open);
  tb_axi_txn txn;
  while (rob_hold_load_on) begin
    foreach (master[p]) begin
      if (ports[p] && master[p].outstanding() < max_open) begin
        txn = traffic.make(p);
        if (txn != null) begin
          txn.qos = rng.chance(15) ? 4'(rng.range(12, 15)) : 4'(rng.below(12));
          master[p].submit(txn);
        end
      end
    end
    @(posedge clk);
  end
endtask

// Port 1 opens a 28-line normal read of ID 7, then normal reads of ID 0 of
// 2, 1 and 32 lines, then a one-line urgent read of ID 0
task automatic rob_hold_round(bit [29:0] pages[$], ref tb_axi_txn urgent[$]);
  bit        [29:0] page;
  tb_axi_txn        holder;
  tb_axi_txn        reads  [4];
  tb_axi_txn        txn;
  int               lines  [3] = '{2, 1, 32};

  page   = pages[rng.below(pages.size())];
  holder = burst_txn(1'b0, {page + 30'(rng.below(36)), 6'h20}, 55, 5, BurstIncr);
  holder.id  = 8'h7;
  holder.qos = QosNormal;
  master[1].submit(holder);
  while (holder.t_addr < 0) @(posedge clk);
  wait_cycles(rng.range(0, 24));

  foreach (lines[k]) begin
    page = pages[rng.below(pages.size())];
    if (lines[k] == 32) txn = qos_read(page + 30'(32 * rng.below(2)), 32, 8'h0, QosNormal);
    else txn = qos_read(page + 30'(rng.below(62)), lines[k], 8'h0, QosNormal);
    reads[k] = txn;
    master[1].submit(txn);
    while (txn.t_addr < 0) @(posedge clk);
    wait_cycles((k == 0) ? 3 : rng.range(20, 40));
  end

  // The urgent read lends its class to the 32-line burst ahead of it
  wait_cycles(rng.range(30, 90));
  txn = qos_read(pages[rng.below(pages.size())] + 30'(rng.below(64)), 1, 8'h0, QosUrgent);
  reads[3] = txn;
  urgent.push_back(txn);
  master[1].submit(txn);

  wait_txn(holder);
  foreach (reads[k]) wait_txn(reads[k]);
endtask

task automatic test_urgent_rob_hold();
  /*verilator no_inline_task*/
  tb_ctrl_t        settings;
  bit       [29:0] pages   [$];
  tb_axi_txn       urgent  [$];
  int              rounds;
  int              random_cycles;
  int              over;
  longint          worst;
  longint          worst_bound;
  longint          latency;

  max_cycles              = 400_000;
  settings                = qos_settings();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 0;
  start(ddr4_3200(), settings);
  if (!model.urgent_checked) tb_log::error("the urgent bound is not checked with these settings");
  model.older_checked = 1'b1;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 16;
  if (!$value$plusargs("RANDOM_CYCLES=%d", random_cycles)) random_cycles = 20000;

  pick_pages(6, pages);
  pages.push_back(next_row_page(pages[0]));
  pages.push_back(next_row_page(pages[1]));
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  traffic.id_count  = 8;
  traffic.max_beats = 4;
  traffic.long_pct  = 2;
  foreach (master[p]) begin
    master[p].set_pace(0, 100);
    master[p].aw_late = 0;
  end

  // Directed rounds on port 1 under the urgent load of the other ports
  rob_hold_load_on = 1'b1;
  fork
    rob_hold_urgent_port(pages);
    rob_hold_random(4'b1100, 8);
  join_none
  wait_cycles(300);
  for (int round = 0; round < rounds; round++) rob_hold_round(pages, urgent);

  // Random traffic with long bursts on ports 1 to 3
  traffic.long_pct = 6;
  fork
    rob_hold_random(4'b0010, 8);
  join_none
  wait_cycles(random_cycles);
  rob_hold_load_on = 1'b0;
  wait_cycles(2);
  wait_idle();

  over        = 0;
  worst       = 0;
  worst_bound = 0;
  foreach (urgent[i]) begin
    if (!urgent[i].done) continue;
    latency = urgent[i].t_done - urgent[i].t_entry - (urgent[i].stall_done - urgent[i].stall_mark);
    if (latency > worst) begin
      worst       = latency;
      worst_bound = urgent[i].bound;
    end
    if (latency > urgent[i].bound) over++;
  end
  $display("MEASURE directed urgent reads: max %0d cycles from entry (bound %0d there) over %0d reads, %0d over their bound",
           worst, worst_bound, urgent.size(), over);
  $display("MEASURE older reads of urgent IDs: max %0d cycles from the urgent entry",
           model.older_worst);
  $display("MEASURE all urgent reads: max %0d cycles over %0d reads, largest bound %0d, least margin %0d",
           model.max_urgent_latency, model.urgent_reads, model.max_urgent_bound,
           model.min_urgent_margin);
  report_dfi_use("urgent_rob_hold");
  if (!model.coverage.exists("older read held to the urgent bound"))
    tb_log::error("no older read of an urgent ID was checked");
endtask
