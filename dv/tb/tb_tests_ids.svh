// =============================================================================
// tb_tests_ids.svh : per-ID read return and urgent QoS reads
// =============================================================================

// =============================================================================
// Common steps
// =============================================================================

localparam bit [3:0] QosUrgent = 4'd15;
localparam bit [3:0] QosNormal = 4'd0;

bit ids_load_on;

function automatic tb_ctrl_t qos_settings();
  tb_ctrl_t settings;
  settings        = ctrl_defaults();
  settings.qos_en = 1;
  return settings;
endfunction

function automatic tb_axi_txn qos_read(bit [29:0] line, int lines, bit [7:0] id, bit [3:0] qos);
  tb_axi_txn txn;
  txn     = burst_txn(1'b0, {line, 6'h0}, 2 * lines, 5, BurstIncr);
  txn.id  = id;
  txn.qos = qos;
  return txn;
endfunction

// Ports 1 to 3 write random full lines, each in its own share of the pages
task automatic ids_write_load(bit [29:0] pages[$]);
  bit [29:0] line;
  int        share;
  share = pages.size() / 3;
  while (ids_load_on) begin
    for (int p = 1; p < NumPorts; p++) begin
      if (master[p].outstanding() < 16) begin
        line = pages[3*rng.below(share)+p-1] + 30'(rng.below(64));
        master[p].submit(line_txn(1'b1, line, rng.bits512(), '1, 8'(p)));
      end
    end
    @(posedge clk);
  end
endtask

task automatic ids_stop_load();
  ids_load_on = 1'b0;
  wait_cycles(2);
  wait_idle();
endtask

function automatic longint counted_latency(tb_axi_txn txn, int port);
  return txn.t_done - txn.t_entry - (master[port].r_stalls - txn.stall_mark);
endfunction

function automatic longint urgent_limit(tb_axi_txn txn);
  return longint'(model.urgent_bound) + model.urgent_load_term(txn) + txn.beats_old +
      txn.beats_urgent + txn.beats_r_line;
endfunction

// =============================================================================
// s6_other_id
// =============================================================================

// Ports 1 to 3 keep the channel busy with writes while port 0 reads
task automatic s6_start(ref bit [29:0] read_pages[$]);
  bit [29:0] write_pages[$];
  start(ddr4_3200(), qos_settings());
  pick_pages(2, read_pages);
  pick_pages(48, write_pages);
  fill_pages(read_pages);
  wait_quiet(200);
  foreach (master[p]) master[p].set_pace(0, 100);

  ids_load_on = 1'b1;
  fork
    ids_write_load(write_pages);
  join_none
  wait_cycles(500);
endtask

task automatic test_s6_other_id();
  /*verilator no_inline_task*/
  bit        [29:0] read_pages[$];
  int               delays    [6] = '{1, 4, 16, 40, 80, 120};
  tb_axi_txn        normal;
  tb_axi_txn        urgent;
  longint           worst;

  s6_start(read_pages);

  worst = 0;
  foreach (delays[k]) begin
    normal = qos_read(read_pages[0], 64, 8'h1, QosNormal);
    urgent = qos_read(read_pages[1] + 30'(rng.below(64)), 1, 8'h2, QosUrgent);
    master[0].submit(normal);
    while (normal.t_addr < 0) @(posedge clk);
    wait_cycles(delays[k]);
    master[0].submit(urgent);
    wait_txn(urgent);
    wait_txn(normal);
    if (urgent.t_done - urgent.t_addr > worst) worst = urgent.t_done - urgent.t_addr;
    $display("RESULT urgent read %0d cycles after the 64-line AR: AR to last R %0d, bound %0d",
             delays[k], urgent.t_done - urgent.t_addr, urgent_limit(urgent));
  end
  ids_stop_load();

  $display("MEASURE s6 urgent read of another ID, AR to last R: max %0d cycles, largest bound %0d, least margin %0d",
           worst, model.max_urgent_bound, model.min_urgent_margin);
endtask

// =============================================================================
// s6_same_id
// =============================================================================

task automatic test_s6_same_id();
  /*verilator no_inline_task*/
  bit        [29:0] read_pages[$];
  int               delays    [6] = '{1, 4, 16, 40, 80, 120};
  tb_axi_txn        normal;
  tb_axi_txn        urgent;
  longint           older;
  longint           worst;

  s6_start(read_pages);

  worst = 0;
  foreach (delays[k]) begin
    normal = qos_read(read_pages[0], 64, 8'h1, QosNormal);
    urgent = qos_read(read_pages[1] + 30'(rng.below(64)), 1, 8'h1, QosUrgent);
    master[0].submit(normal);
    while (normal.t_addr < 0) @(posedge clk);
    wait_cycles(delays[k]);
    master[0].submit(urgent);
    wait_txn(urgent);
    wait_txn(normal);

    // The older read is lent the urgent class from the entry of the urgent read
    older = normal.t_done - urgent.t_entry;
    $display("RESULT urgent read %0d cycles after the 64-line AR: older read %0d, urgent %0d cycles after entry, bound %0d",
             delays[k], older, counted_latency(urgent, 0), urgent_limit(urgent));
    if (older > urgent_limit(urgent))
      tb_log::error($sformatf(
                    "older read of the urgent ID ended %0d cycles after its entry, bound %0d",
                    older,
                    urgent_limit(urgent)
                    ));
    if (counted_latency(urgent, 0) > worst) worst = counted_latency(urgent, 0);
  end
  ids_stop_load();

  $display("MEASURE s6 urgent read behind 128 beats of its ID, entry to last R: max %0d cycles",
           worst);
endtask

// =============================================================================
// rand_ids
// =============================================================================

task automatic test_rand_ids();
  /*verilator no_inline_task*/
  tb_ctrl_t        settings;
  bit       [29:0] pages    [$];
  int              bursts;
  int              passed;

  settings              = qos_settings();
  settings.page_policy0 = seed % 3;
  settings.page_policy1 = settings.page_policy0;
  start(ddr4_3200(), settings);
  pick_pages(4, pages);
  pages.push_back(next_row_page(pages[0]));
  pages.push_back(next_row_page(pages[1]));
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);

  // Low RREADY and BREADY rates, so responses of several IDs pile up
  traffic.id_count = 8;
  foreach (master[p]) master[p].set_pace(rng.range(0, 20), rng.range(20, 70));
  if (!$value$plusargs("BURSTS=%d", bursts)) bursts = 600;
  run_random(4'b1111, bursts, 16);

  passed = model.coverage.exists("read passed an older read of another ID") ?
      model.coverage["read passed an older read of another ID"] : 0;
  $display("MEASURE reads returned ahead of an older read of another ID: %0d", passed);
  if (passed == 0) tb_log::error("no read returned ahead of an older read of another ID");
endtask

// =============================================================================
// urgent_bound_qos
// =============================================================================

task automatic test_urgent_bound_qos();
  /*verilator no_inline_task*/
  bit        [29:0] read_pages [$];
  bit        [29:0] write_pages[$];
  bit        [29:0] line;
  tb_axi_txn        urgent     [$];
  tb_axi_txn        normal     [$];
  int               cycles;
  int               open;

  start(ddr4_3200(), qos_settings());
  pick_pages(4, read_pages);
  pick_pages(64, write_pages);
  fill_pages(read_pages);
  wait_quiet(200);

  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
  foreach (master[p]) master[p].set_pace(0, 100);

  // Port 3 keeps four urgent reads and four normal bursts open
  ids_load_on = 1'b1;
  fork
    ids_write_load(write_pages);
  join_none
  for (int cycle = 0; cycle < cycles; cycle++) begin
    open = 0;
    foreach (urgent[i]) if (!urgent[i].done) open++;
    if (open < 4) begin
      line = read_pages[rng.below(4)] + 30'(rng.below(64));
      urgent.push_back(qos_read(line, 1, 8'(rng.below(4)), 4'(12 + rng.below(4))));
      master[3].submit(urgent[urgent.size()-1]);
    end
    open = 0;
    foreach (normal[i]) if (!normal[i].done) open++;
    if (open < 4) begin
      line = read_pages[rng.below(4)] + 30'(8 * rng.below(7));
      normal.push_back(qos_read(line, rng.range(1, 8), 8'(4 + rng.below(4)), 4'(rng.below(12))));
      master[3].submit(normal[normal.size()-1]);
    end
    urgent = urgent.find with (!item.done);
    normal = normal.find with (!item.done);
    @(posedge clk);
  end
  ids_stop_load();

  $display("MEASURE urgent QoS read beside normal reads, AR to last R: max %0d cycles over %0d reads, largest bound %0d, least margin %0d",
           model.max_urgent_latency, model.urgent_reads, model.max_urgent_bound,
           model.min_urgent_margin);
  if (model.urgent_reads == 0) tb_log::error("no urgent read completed");
endtask

// =============================================================================
// rob_full_urgent
// =============================================================================

task automatic test_rob_full_urgent();
  /*verilator no_inline_task*/
  bit        [29:0] pages  [$];
  tb_axi_txn        normal [$];
  tb_axi_txn        urgent;
  longint           held;

  start(ddr4_3200(), qos_settings());
  pick_pages(2, pages);
  fill_pages(pages);
  wait_quiet(200);
  master[0].set_pace(0, 0);

  // 32 normal lines against the 20 the buffer takes for the normal class
  for (int k = 0; k < 4; k++) begin
    normal.push_back(qos_read(pages[0] + 30'(8 * k), 8, 8'(k + 1), QosNormal));
    master[0].submit(normal[k]);
  end
  wait_cycles(600);
  if (!axi_rsp[0].r_valid) tb_log::error("no R beat waiting while RREADY is low");

  urgent = qos_read(pages[1] + 30'(rng.below(64)), 1, 8'h7, QosUrgent);
  master[0].submit(urgent);
  wait_cycles(200);
  if (urgent.t_addr < 0) tb_log::error("urgent read not accepted while the buffer was full");
  held = master[0].r_stalls;

  master[0].set_pace(0, 100);
  foreach (normal[k]) wait_txn(normal[k]);
  wait_txn(urgent);

  $display("MEASURE urgent read behind a full reorder buffer: %0d cycles counted, %0d with RREADY low, bound %0d",
           counted_latency(urgent, 0), held - urgent.stall_mark, urgent_limit(urgent));
endtask

// =============================================================================
// lend_chain
// =============================================================================

// Port 3 keeps four one-line urgent reads of two pages open
task automatic ids_urgent_load(bit [29:0] first, bit [29:0] second);
  tb_axi_txn open_reads[$];
  bit [29:0] line;
  while (ids_load_on) begin
    open_reads = open_reads.find with (!item.done);
    if (open_reads.size() < 4) begin
      line = (rng.below(2) == 0 ? first : second) + 30'(rng.below(64));
      open_reads.push_back(qos_read(line, 1, 8'(rng.below(4)), QosUrgent));
      master[3].submit(open_reads[open_reads.size()-1]);
    end
    @(posedge clk);
  end
endtask

// Port 3 keeps four urgent reads open, so the old-data read of a partial write
// in the normal class waits behind them, while the normal read of its line and
// then the urgent read of the same ID arrive on port 0
task automatic test_lend_chain();
  /*verilator no_inline_task*/
  bit        [29:0] pages  [$];
  bit        [29:0] line;
  tb_axi_txn        write;
  tb_axi_txn        older;
  tb_axi_txn        urgent;
  tb_daddr_t        where;
  longint           older_end;
  longint           worst;
  int               queued;
  bit               written;

  start(ddr4_3200(), qos_settings());
  pick_pages(4, pages);
  fill_pages(pages);
  wait_quiet(100, 20000);
  foreach (master[p]) master[p].set_pace(0, 100);
  worst  = 0;
  queued = 0;

  for (int round = 0; round < 12; round++) begin
    line  = pages[0] + 30'(rng.below(64));
    where = map.decode(line);

    // A refresh pulled in while the port was idle must be over first
    wait_idle();
    wait_quiet(200);

    ids_load_on = 1'b1;
    fork
      ids_urgent_load(pages[2], pages[3]);
    join_none
    wait_cycles(20);

    u_mon.log_cmds.delete();
    u_mon.log_on = 1'b1;
    write        = line_txn(1'b1, line, rng.bits512(), partial_strobes(), 8'h1);
    master[1].submit(write);
    wait_txn(write);

    // The normal read forwards from the partial write, the urgent read waits
    // for it in per-ID order
    older = line_txn(1'b0, line, '0, '1, 8'h5);
    master[0].submit(older);
    while (older.t_addr < 0) @(posedge clk);
    wait_cycles(rng.range(4, 12));
    urgent = qos_read(pages[1] + 30'(rng.below(64)), 1, 8'h5, QosUrgent);
    master[0].submit(urgent);
    wait_txn(urgent);
    wait_txn(older);
    ids_load_on  = 1'b0;
    u_mon.log_on = 1'b0;

    written = 1'b0;
    foreach (u_mon.log_cmds[i]) begin
      if (u_mon.log_cmds[i].cycle <= urgent.t_addr && is_write(u_mon.log_cmds[i].cmd.kind) &&
          u_mon.log_cmds[i].cmd.bg == where.bg && u_mon.log_cmds[i].cmd.ba == where.ba &&
          u_mon.log_cmds[i].cmd.col == 8 * where.col)
        written = 1'b1;
    end
    if (!written) queued++;

    older_end = older.t_done - urgent.t_entry;
    $display("RESULT round %0d: older read %0d, urgent %0d cycles after entry, bound %0d, write %s",
             round, older_end, counted_latency(urgent, 0), urgent_limit(urgent),
             written ? "issued" : "queued");
    if (older_end > urgent_limit(urgent))
      tb_log::error($sformatf(
                    "older read of the urgent ID ended %0d cycles after its entry, bound %0d",
                    older_end,
                    urgent_limit(urgent)
                    ));
    if (counted_latency(urgent, 0) > worst) worst = counted_latency(urgent, 0);
    wait_in_dram(line);
  end
  wait_idle();

  $display("MEASURE urgent read behind a read that waits for a partial write: max %0d cycles, write still queued in %0d of 12 rounds",
           worst, queued);
  if (queued == 0) tb_log::error("the partial write was always issued before the urgent read");
endtask

// =============================================================================
// reset_mid_ids
// =============================================================================

function automatic int distinct_read_ids(int port);
  bit seen[bit [7:0]];
  foreach (master[port].read_queue[i]) seen[master[port].read_queue[i].id] = 1'b1;
  return seen.num();
endfunction

// A port with a burst part-way through R and reads of several IDs open
function automatic int port_mid_burst(int min_ids);
  tb_axi_txn holder;
  foreach (master[p]) begin
    holder = master[p].r_holder;
    if (holder != null && holder.rdata.size() > 0 && holder.rdata.size() < holder.len &&
        distinct_read_ids(p) >= min_ids)
      return p;
  end
  return -1;
endfunction

task automatic test_reset_mid_ids();
  /*verilator no_inline_task*/
  bit        [29:0] pages   [$];
  bit        [29:0] line;
  tb_apb_op         first_op;
  tb_axi_txn        first   [$];
  tb_axi_txn        txn;
  longint           release_cycle;
  int               port;
  int               waited;

  start(ddr4_3200(), qos_settings());
  pick_pages(4, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  traffic.id_count = 8;
  foreach (master[p]) master[p].set_pace(rng.range(0, 20), rng.range(40, 90));

  // Traffic until a port is part-way through a burst with three IDs open
  port   = -1;
  waited = 0;
  while ((port < 0 || waited < 300) && waited < 20000) begin
    foreach (master[p]) begin
      if (master[p].outstanding() < 12) begin
        txn = traffic.make(p);
        if (txn != null) master[p].submit(txn);
      end
    end
    @(posedge clk);
    waited++;
    port = port_mid_burst(3);
  end
  if (port < 0) tb_log::error("no port had a burst part-way through R with three IDs open");
  $display("RESULT reset after %0d cycles, port %0d at beat %0d with %0d read IDs open", waited,
           port, port < 0 ? 0 : master[port].r_holder.rdata.size(), port < 0 ? 0 :
           distinct_read_ids(port));

  #(Settle);
  rst_n = 1'b0;
  wait_cycles(2);
  model.reset();
  wait_cycles(10);

  // APB and AXI accesses from the first cycle after reset
  #(Settle);
  rst_n         = 1'b1;
  release_cycle = longint'(tb_log::cycle);
  first_op      = new();
  first_op.addr = RegId;
  apb.queue.push_back(first_op);
  line = pages[0] + 30'(rng.below(64));
  first.push_back(line_txn(1'b1, line, rng.bits512(), '1, 8'h3));
  master[0].submit(first[0]);
  for (int k = 0; k < 3; k++) begin
    first.push_back(qos_read(pages[1] + 30'(2 * k), 2, 8'(4 + k), k == 2 ? QosUrgent : QosNormal));
    first[k+1].check_data = 1'b0;
    master[1].submit(first[k+1]);
  end

  while (!first_op.done) @(posedge clk);
  if (first_op.slverr || first_op.rdata != IdValue || first_op.t_access != release_cycle + 1)
    tb_log::error($sformatf(
                  "first APB read after reset: %h, pslverr %0d, cycle %0d, expected cycle %0d",
                  first_op.rdata,
                  first_op.slverr,
                  first_op.t_access,
                  release_cycle + 1
                  ));
  foreach (first[k]) if (first[k].t_addr >= 0) tb_log::error("AXI accepted a burst before init");

  program_and_init(dram_cfg, ctrl);
  foreach (first[k]) wait_txn(first[k]);
  run_txn(2, line_txn(1'b0, line, '0, '1, 8'h5));

  traffic.pages.delete();
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  run_random(4'b1111, 80, 12);
endtask

// =============================================================================
// alert_mid_ids
// =============================================================================

task automatic test_alert_mid_ids();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages [$];
  bit           [29:0] lines [$];
  longint              sample;
  int                  port;
  int                  waited;

  max_cycles            = 400_000;
  cfg                   = ddr4_3200();
  settings              = qos_settings();
  settings.page_policy0 = 0;
  settings.page_policy1 = 0;
  alert_start(cfg, settings);
  alert_pool(pages);
  page_lines(pages, lines);

  traffic.id_count = 8;
  foreach (master[p]) master[p].set_pace(rng.range(0, 20), rng.range(40, 90));
  alert_traffic_on = 1'b1;
  fork
    alert_random_traffic(4'b1111, 12);
  join_none

  // The next RD is corrupted while a burst is part-way through R
  port   = -1;
  waited = 0;
  while ((port < 0 || waited < 400) && waited < 20000) begin
    @(posedge clk);
    waited++;
    port = port_mid_burst(3);
  end
  if (port < 0) tb_log::error("no port had a burst part-way through R with three IDs open");
  $display("RESULT parity error injected after %0d cycles, port %0d with %0d read IDs open",
           waited, port, port < 0 ? 0 : distinct_read_ids(port));
  u_phy.corrupt_parity_next(CmdRd, rng.below(4));
  wait_alert(1, 20000, sample);
  if (sample >= 0) begin
    wait_alert_count(1);
    check_alert_log(sample, 1, 2'b01);
  end

  wait_cycles(1000);
  alert_stop_traffic();
  check_lines(lines);
  check_alert_end(1, 1);
endtask
