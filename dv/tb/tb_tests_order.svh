// =============================================================================
// tb_tests_order.svh : same-line ordering, forwarding, retire and reset
// =============================================================================

function automatic bit [511:0] merge_line(bit [511:0] old_line, bit [511:0] data, bit [63:0] strb);
  bit [511:0] result;
  result = old_line;
  for (int b = 0; b < 64; b++) if (strb[b]) result[8*b+:8] = data[8*b+:8];
  return result;
endfunction

function automatic bit [511:0] read_value(tb_axi_txn txn);
  foreach (txn.rresp[beat])
  if (txn.rresp[beat] != 2'b00)
    tb_log::error($sformatf(
                  "beat %0d resp %0d, expected OKAY: %s", beat, txn.rresp[beat], txn.text()));
  return {txn.rdata[1], txn.rdata[0]};
endfunction

// =============================================================================
// same_line_race
// =============================================================================

// The partial write and the full write come from different ports, so their
// order is free, and the read may fall anywhere around them
task automatic test_same_line_race();
  /*verilator no_inline_task*/
  bit        [ 29:0] pages        [$];
  bit        [ 29:0] line;
  bit        [511:0] initial_data;
  bit        [511:0] partial_data;
  bit        [511:0] full_data;
  bit        [ 63:0] strb;
  bit        [511:0] seen;
  bit        [511:0] final_data;
  bit        [511:0] choices      [4];
  tb_axi_txn         txn;
  tb_axi_txn         partial;
  tb_axi_txn         full;
  tb_axi_txn         read;
  tb_axi_txn         last;
  int                skew         [3];
  int                outcome      [5];
  int                index;

  start(ddr4_3200(), ctrl_defaults());
  pick_pages(2, pages);
  fill_pages(pages);
  random_pace(20, 60);
  foreach (outcome[k]) outcome[k] = 0;

  for (int iter = 0; iter < 96; iter++) begin
    line         = pages[iter%2] + 30'(iter / 2);
    initial_data = rng.bits512();
    txn          = line_txn(1'b1, line, initial_data);
    run_txn(0, txn);
    wait_cycles(rng.range(0, 200));

    partial_data = rng.bits512();
    full_data    = rng.bits512();
    strb         = rng.next();
    if (strb == '1) strb[0] = 1'b0;
    partial         = line_txn(1'b1, line, partial_data, strb);
    full            = line_txn(1'b1, line, full_data);
    read            = line_txn(1'b0, line);
    read.check_data = 1'b0;
    foreach (skew[k]) skew[k] = rng.range(0, 3);
    for (int step = 0; step <= 3; step++) begin
      if (skew[0] == step) master[1].submit(partial);
      if (skew[1] == step) master[2].submit(read);
      if (skew[2] == step) master[3].submit(full);
      @(posedge clk);
    end
    wait_txn(partial);
    wait_txn(read);
    wait_txn(full);
    last = line_txn(1'b0, line);
    last.check_data = 1'b0;
    run_txn(0, last);

    choices[0] = initial_data;
    choices[1] = merge_line(initial_data, partial_data, strb);
    choices[2] = full_data;
    choices[3] = merge_line(full_data, partial_data, strb);
    seen       = read_value(read);
    final_data = read_value(last);

    index      = 4;
    for (int k = 3; k >= 0; k--) if (seen == choices[k]) index = k;
    outcome[index]++;
    if (index == 4)
      tb_log::error($sformatf(
                    "race read of %s returned a line that is no permitted version", map.text(line)
                    ));
    if (final_data != choices[2] && final_data != choices[3])
      tb_log::error($sformatf(
                    "final content of %s is neither order of the two writes", map.text(line)));
    if (index == 1 && final_data != choices[2])
      tb_log::error(
          $sformatf(
          "%s: read saw the partial write first, but the full write was lost", map.text(line)));
    if (index == 3 && final_data != choices[3])
      tb_log::error($sformatf(
                    "%s: read saw the partial write last, final content differs", map.text(line)));

    model.forget(line);
    model.preset(line, final_data);
  end
  $display("RESULT race reads: old %0d, partial first %0d, full %0d, full then partial %0d",
           outcome[0], outcome[1], outcome[2], outcome[3]);
endtask

// =============================================================================
// r1_chain
// =============================================================================

task automatic r1_case(bit [29:0] line, int shape, bit read_after_b);
  tb_axi_txn first;
  tb_axi_txn second;
  tb_axi_txn read;
  bit [63:0] strb;

  case (shape)
    0: begin
      first = line_txn(1'b1, line, rng.bits512());
      strb  = rng.next();
      if (strb == '1) strb[5] = 1'b0;
      second = line_txn(1'b1, line, rng.bits512(), strb);
    end
    default: begin
      first  = line_txn(1'b1, line, rng.bits512(), 64'h0000_0000_FFFF_FFFF);
      second = line_txn(1'b1, line, rng.bits512(), 64'hFFFF_FFFF_0000_0000);
    end
  endcase
  read = line_txn(1'b0, line, '0, '1, 8'h1);

  master[0].submit(first);
  master[0].submit(second);
  if (read_after_b) begin
    wait_txn(second);
    master[0].submit(read);
  end else begin
    master[0].submit(read);
  end
  wait_txn(read);
  wait_idle();
  wait_quiet(100);
endtask

task automatic test_r1_chain();
  /*verilator no_inline_task*/
  tb_ctrl_t settings;
  bit [29:0] pages[$];
  bit [29:0] line;

  settings = ctrl_defaults();
  start(ddr4_3200(), settings);
  pick_pages(1, pages);
  fill_pages(pages);
  wait_quiet(200);
  master[0].set_pace(0, 100);

  for (int iter = 0; iter < 24; iter++) begin
    line = pages[0] + 30'(iter);
    r1_case(line, iter % 2, iter % 3 == 2);
  end

  // The same chains with the read in the urgent class
  settings.urgent_port_en = 1;
  settings.urgent_port    = 0;
  reg_write(RegQos, {23'h0, 1'(settings.qos_en), 4'(settings.qos_thresh), 1'b0, 1'b1, 2'd0});
  // The ports act on a register write two cycles after its access phase
  wait_cycles(2);
  set_config(dram_cfg, settings);
  for (int iter = 24; iter < 48; iter++) begin
    line = pages[0] + 30'(iter);
    r1_case(line, iter % 2, iter % 3 == 2);
  end
endtask

// =============================================================================
// r4_fwd_stream
// =============================================================================

task automatic test_r4_fwd_stream();
  /*verilator no_inline_task*/
  tb_ctrl_t         settings;
  bit        [29:0] stream_pages    [2] [$];
  bit        [29:0] all_pages       [$];
  bit        [29:0] write_pages     [$];
  bit        [29:0] next_line       [2];
  int               stream_left     [2];
  int               write_left;
  int               write_index;
  tb_axi_txn        written         [$];
  tb_axi_txn        txn;
  bit        [31:0] forwards_before;
  bit        [31:0] forwards_after;

  settings = ctrl_defaults();
  settings.page_policy0 = 0;
  start(ddr4_3200(), settings);

  pick_pages(10, all_pages);
  for (int k = 0; k < 4; k++) begin
    stream_pages[0].push_back(all_pages[k]);
    stream_pages[1].push_back(all_pages[4+k]);
  end
  write_pages.push_back(all_pages[8]);
  write_pages.push_back(all_pages[9]);
  fill_pages(all_pages);
  wait_quiet(200);
  read_event(EvtForward, forwards_before);

  foreach (master[p]) master[p].set_pace(0, 100);
  master[2].set_pace(10, 90);
  master[3].set_pace(10, 90);
  stream_left[0] = 256;
  stream_left[1] = 256;
  write_left     = 96;
  write_index    = 0;

  while (stream_left[0] + stream_left[1] + write_left > 0 || written.size() != 0) begin
    // Two sequential read streams
    for (int s = 0; s < 2; s++) begin
      if (stream_left[s] > 0 && master[s].outstanding() < 16) begin
        next_line[s] = stream_pages[s][(256-stream_left[s])/64] + 30'((256 - stream_left[s]) % 64);
        master[s].submit(line_txn(1'b0, next_line[s], '0, '1, 8'(s)));
        stream_left[s]--;
      end
    end

    // Full-line writes, and reads of the same lines right behind them
    if (write_left > 0 && master[3].outstanding() < 8) begin
      txn = line_txn(1'b1, write_pages[write_index/64] + 30'(write_index % 64), rng.bits512(), '1,
                     8'h3);
      master[3].submit(txn);
      written.push_back(txn);
      write_index = (write_index + 1) % 128;
      write_left--;
    end
    if (written.size() != 0 && written[0].t_addr >= 0 && master[2].outstanding() < 8) begin
      txn = written.pop_front();
      master[2].submit(line_txn(1'b0, 30'(txn.addr >> 6), '0, '1, 8'h2));
    end
    @(posedge clk);
  end
  wait_idle();
  read_event(EvtForward, forwards_after);
  $display("MEASURE forwards during the streams: %0d", forwards_after - forwards_before);
  if (forwards_after == forwards_before) tb_log::error("no read was answered from the write queue");
endtask

// =============================================================================
// r5_retire
// =============================================================================

// Keeps port 2 writing other lines, so freed write-queue slots are reused
task automatic filler_step(bit [29:0] page, int cycles);
  repeat (cycles) begin
    if (master[2].outstanding() < 4)
      master[2].submit(line_txn(1'b1, page + 30'(rng.below(64)), rng.bits512(), '1, 8'h55));
    @(posedge clk);
  end
endtask

task automatic test_r5_retire();
  /*verilator no_inline_task*/
  bit [29:0] pages[$];
  bit [29:0] line;
  tb_axi_txn write;
  tb_axi_txn read;

  start(ddr4_3200(), ctrl_defaults());
  pick_pages(2, pages);
  fill_pages(pages);
  foreach (master[p]) master[p].set_pace(0, 100);

  for (int delay = 0; delay < 160; delay++) begin
    line  = pages[0] + 30'(delay % 64);
    write = line_txn(1'b1, line, rng.bits512(), '1, 8'h0);
    master[0].submit(write);
    while (!write.done) filler_step(pages[1], 1);
    filler_step(pages[1], delay);
    read = line_txn(1'b0, line, '0, '1, 8'h1);
    master[1].submit(read);
    while (!read.done) filler_step(pages[1], 1);
  end
  wait_idle();
endtask

// =============================================================================
// reset_mid
// =============================================================================

task automatic test_reset_mid();
  /*verilator no_inline_task*/
  tb_ctrl_t         settings;
  bit        [29:0] pages         [$];
  bit        [29:0] line;
  tb_apb_op         op;
  tb_apb_op         first_op;
  tb_axi_txn        write;
  tb_axi_txn        read;
  tb_axi_txn        txn;
  longint           release_cycle;
  int               run;

  // Values away from reset, to see the reset take them back
  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.qos_thresh   = 5;
  settings.wr_hi_wm     = 40;
  settings.age_urgent   = 40;
  start(ddr4_3200(), settings);
  pick_pages(4, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  random_pace(30, 50);

  // Traffic on every port and register reads until the reset
  run = rng.range(600, 2000);
  for (int k = 0; k < run; k++) begin
    foreach (master[p]) begin
      if (master[p].outstanding() < 6) begin
        txn = traffic.make(p);
        if (txn != null) master[p].submit(txn);
      end
    end
    if (k % 5 == 0 && apb.queue.size() == 0) begin
      op      = new();
      op.addr = (k % 2 == 0) ? RegStatus : RegId;
      apb.queue.push_back(op);
    end
    @(posedge clk);
  end
  $display("RESULT reset after %0d cycles with %0d, %0d, %0d, %0d bursts open", run,
           master[0].outstanding(), master[1].outstanding(), master[2].outstanding(),
           master[3].outstanding());

  #(Settle);
  rst_n = 1'b0;
  wait_cycles(2);
  model.reset();
  wait_cycles(10);

  // An APB and two AXI accesses start in the first cycle after the reset
  #(Settle);
  rst_n         = 1'b1;
  release_cycle = longint'(tb_log::cycle);
  first_op      = new();
  first_op.addr = RegId;
  apb.queue.push_back(first_op);
  line = pages[0] + 30'(rng.below(64));
  write = line_txn(1'b1, line, rng.bits512(), '1, 8'h7);
  read = line_txn(1'b0, pages[1], '0, '1, 8'h9);
  read.check_data = 1'b0;
  master[0].submit(write);
  master[1].submit(read);

  while (!first_op.done) @(posedge clk);
  if (first_op.slverr || first_op.rdata != IdValue)
    tb_log::error(
        $sformatf(
        "first APB read after reset returned %h, pslverr %0d", first_op.rdata, first_op.slverr));
  if (first_op.t_access != release_cycle + 1)
    tb_log::error($sformatf(
                  "first APB access completed in cycle %0d, expected %0d",
                  first_op.t_access,
                  release_cycle + 1
                  ));

  // Registers are back at their reset values
  reg_expect(RegPage, 32'h0040_0005, "PAGE after reset");
  reg_expect(RegSched, 32'h4008_1030, "SCHED after reset");
  reg_expect(RegQos, 32'h0000_00B0, "QOS after reset");
  reg_expect(RegAge0, 32'h0400_0020, "AGE0 after reset");
  if (write.t_addr >= 0 || read.t_addr >= 0) tb_log::error("AXI accepted a burst before init");

  program_and_init(dram_cfg, settings);
  wait_txn(write);
  wait_txn(read);
  txn = line_txn(1'b0, line);
  run_txn(2, txn);

  // The memory is new after the reset, so the pool is written again
  traffic.pages.delete();
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  run_random(4'b1111, 60, 6);
endtask
