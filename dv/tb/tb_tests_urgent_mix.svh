// =============================================================================
// tb_tests_urgent_mix.svh : random urgent reads behind older reads of their ID
// =============================================================================

localparam int MixLendPort = 1;

bit urgent_mix_on;
tb_axi_txn urgent_mix_reads[$];
tb_axi_txn urgent_mix_lend[$];
int urgent_mix_qos;

// =============================================================================
// Port loads
// =============================================================================

// Port 0 is the urgent port and keeps four one-line reads open
task automatic urgent_mix_port0(bit [29:0] pages[$]);
  tb_axi_txn        txn;
  bit        [29:0] line;
  while (urgent_mix_on) begin
    if (master[0].outstanding() < 4) begin
      line = pages[rng.below(pages.size())] + 30'(rng.below(64));
      txn  = line_txn(1'b0, line, '0, '1, 8'(rng.below(4)));
      master[0].submit(txn);
      urgent_mix_reads.push_back(txn);
    end
    @(posedge clk);
  end
endtask

// Short random bursts with a few long ones, 15% of them at AxQOS 15
task automatic urgent_mix_random(int max_open);
  tb_axi_txn txn;
  while (urgent_mix_on) begin
    for (int p = 2; p < NumPorts; p++) begin
      if (master[p].outstanding() >= max_open) continue;
      txn = traffic.make(p);
      if (txn == null) continue;
      if (traffic.rng.chance(15)) begin
        txn.qos = QosUrgent;
        urgent_mix_qos++;
      end else begin
        txn.qos = 4'(traffic.rng.below(12));
      end
      master[p].submit(txn);
      if (!txn.write) urgent_mix_reads.push_back(txn);
    end
    @(posedge clk);
  end
endtask

// Reads of port 1 that are submitted and not yet done, per ID
function automatic void urgent_mix_open_ids(ref int count[bit [7:0]]);
  count.delete();
  foreach (master[MixLendPort].ar_queue[i]) count[master[MixLendPort].ar_queue[i].id]++;
  foreach (master[MixLendPort].read_queue[i]) count[master[MixLendPort].read_queue[i].id]++;
endfunction

// One or two lines, or 3 to 32 lines from the start or from byte 32 of a line
function automatic tb_axi_txn urgent_mix_read(bit [29:0] pages[$], bit [7:0] id);
  tb_axi_txn        txn;
  bit        [29:0] line;
  int               pick;
  int               lines;
  pick  = rng.below(100);
  lines = (pick < 40) ? 1 : (pick < 65) ? 2 : rng.range(3, 32);
  line  = pages[rng.below(pages.size())] + 30'(rng.below(65 - lines));
  if (lines > 2 && rng.chance(50))
    txn = burst_txn(1'b0, {line, 6'h20}, 2 * (lines - 1), 5, BurstIncr);
  else txn = burst_txn(1'b0, {line, 6'h0}, 2 * lines, 5, BurstIncr);
  txn.id  = id;
  txn.qos = 4'(rng.below(12));
  return txn;
endfunction

// Port 1 reads over a set of four IDs that changes one ID at a time. A read
// of 16 lines or more that finds no urgent read open or planned is followed
// 20 to 100 cycles later, in urgent_pct of the cases, by a one-line AxQOS 15
// read of its ID, which lends its class to the reads of that ID still open.
// One normal submission in 50 is replaced by such a read of any ID with
// reads open.
//
// Port 1 holds at most one urgent read, and no new read takes its ID until
// it is done. A younger urgent or lent burst of another ID could otherwise
// hold R ahead of it, which B_U does not count.
task automatic urgent_mix_port1(bit [29:0] pages[$], int max_open, int urgent_pct);
  bit        [7:0] ids    [4];
  bit        [7:0] id;
  bit        [7:0] waiting[$];
  int              count  [bit [7:0]];
  bit              taken;
  longint          now;
  longint          turn;
  longint          due;
  bit        [7:0] due_id;
  tb_axi_txn       urgent;
  tb_axi_txn       txn;

  // First set and its turnover
  foreach (ids[k]) ids[k] = 8'(2 * k);
  turn = longint'(tb_log::cycle) + rng.range(500, 2000);
  due  = -1;

  while (urgent_mix_on) begin
    now = longint'(tb_log::cycle);
    if (now >= turn) begin
      do begin
        id    = 8'(rng.below(8));
        taken = 1'b0;
        foreach (ids[k]) if (ids[k] == id) taken = 1'b1;
      end while (taken);
      ids[rng.below(4)] = id;
      turn += rng.range(500, 2000);
    end
    if (urgent != null && urgent.done) urgent = null;
    urgent_mix_open_ids(count);

    // Planned urgent read, dropped when its ID has no read open any more
    if (due >= 0 && now >= due) begin
      due = -1;
      if (count.exists(due_id)) begin
        urgent = urgent_mix_urgent(pages, due_id);
        count[due_id]++;
      end
    end

    if (master[MixLendPort].reads_open < max_open) begin
      waiting.delete();
      foreach (count[key]) waiting.push_back(key);
      if (urgent == null && due < 0 && waiting.size() != 0 && rng.chance(2)) begin
        urgent = urgent_mix_urgent(pages, waiting[rng.below(waiting.size())]);
      end else begin
        id = ids[rng.below(4)];

        // Six IDs at most, so that no read waits for the normal ID limit
        if ((urgent == null || id != urgent.id) && (count.exists(id) || count.num() < 6)) begin
          txn = urgent_mix_read(pages, id);
          master[MixLendPort].submit(txn);
          urgent_mix_reads.push_back(txn);
          if (urgent == null && due < 0 && txn.lines() >= 16 && rng.chance(urgent_pct)) begin
            due    = now + rng.range(20, 100);
            due_id = id;
          end
        end
      end
    end
    @(posedge clk);
  end
endtask

function automatic tb_axi_txn urgent_mix_urgent(bit [29:0] pages[$], bit [7:0] id);
  tb_axi_txn txn;
  txn = qos_read(pages[rng.below(pages.size())] + 30'(rng.below(64)), 1, id, QosUrgent);
  master[MixLendPort].submit(txn);
  urgent_mix_reads.push_back(txn);
  urgent_mix_lend.push_back(txn);
  return txn;
endfunction

// =============================================================================
// Results
// =============================================================================

function automatic longint urgent_mix_counted(tb_axi_txn txn);
  return txn.t_done - txn.t_entry - (txn.stall_done - txn.stall_mark);
endfunction

// Writes to the lines of an urgent read and of the older reads of its ID
// from 4096 cycles before their AR, for the trace of a read over its bound
function automatic int urgent_mix_writes_near(tb_axi_txn urgent);
  tb_axi_txn        read;
  bit        [29:0] line;
  int               writes;
  writes = 0;
  foreach (urgent_mix_reads[i]) begin
    read = urgent_mix_reads[i];
    if (read.port != urgent.port || read.id != urgent.id || read.t_addr > urgent.t_addr) continue;
    if (read.t_done < urgent.t_entry) continue;
    foreach (read.segments[s]) begin
      line = read.segments[s].line;
      if (!model.image.exists(line)) continue;
      foreach (model.image[line].versions[v])
      if (model.image[line].versions[v].port >= 0 &&
          model.image[line].versions[v].aw_cycle >= read.t_addr - 4096 &&
          model.image[line].versions[v].aw_cycle <= urgent.t_done)
        writes++;
    end
  end
  return writes;
endfunction

function automatic void urgent_mix_report(int cycles);
  tb_axi_txn worst;
  longint    margin;
  longint    least;
  longint    longest;
  int        urgent;
  int        over;
  int        behind;
  int        behind_long;

  // Urgent one-line reads of every port
  least  = 1 << 30;
  urgent = 0;
  over   = 0;
  foreach (urgent_mix_reads[i]) begin
    if (!urgent_mix_reads[i].done || !urgent_mix_reads[i].urgent || urgent_mix_reads[i].lines() != 1)
      continue;
    if (urgent_mix_reads[i].bound < 0) continue;
    urgent++;
    margin = urgent_mix_reads[i].bound - urgent_mix_counted(urgent_mix_reads[i]);
    if (margin < 0) begin
      over++;
      tb_log::info($sformatf(
                   "urgent read #%0d over its bound: %0d writes near its lines",
                   urgent_mix_reads[i].uid,
                   urgent_mix_writes_near(
                       urgent_mix_reads[i]
                   )
                   ));
    end
    if (margin < least) begin
      least = margin;
      worst = urgent_mix_reads[i];
    end
  end
  if (worst == null) begin
    tb_log::error("no urgent one-line read was checked");
    return;
  end
  $display(
      "MEASURE urgent_mix urgent reads: %0d of %0d over their bound, worst margin %0d cycles (%0d from entry against %0d, port %0d ID %0h, B_old %0d, B_U %0d, B_R %0d, L_U %0d)",
      over, urgent, least, urgent_mix_counted(worst), worst.bound, worst.port, worst.id,
      worst.beats_old, worst.beats_urgent, worst.beats_r_line, worst.lines_urgent);

  // Urgent reads of port 1 and the older reads they waited for
  longest     = 0;
  behind      = 0;
  behind_long = 0;
  foreach (urgent_mix_lend[i]) begin
    if (!urgent_mix_lend[i].done) continue;
    if (urgent_mix_counted(urgent_mix_lend[i]) > longest)
      longest = urgent_mix_counted(urgent_mix_lend[i]);
    if (urgent_mix_lend[i].beats_old > 0) behind++;
    if (urgent_mix_lend[i].beats_old >= 32) behind_long++;
  end
  $display(
      "MEASURE urgent_mix port 1 urgent reads: %0d, max %0d cycles from entry, %0d behind older reads of their ID, %0d with B_old of 32 beats or more",
      urgent_mix_lend.size(), longest, behind, behind_long);
  $display("MEASURE urgent_mix older reads of urgent IDs: max %0d cycles from the urgent entry",
           model.older_worst);
  $display(
      "MEASURE urgent_mix load: %0d reads and %0d writes checked, %0d bursts at AxQOS 15 on ports 2 and 3",
      model.reads_checked, model.writes_checked, urgent_mix_qos);
  report_dfi_use("urgent_mix");

  // The mix must have formed
  if (behind < cycles / 3000 || behind_long < cycles / 10000)
    tb_log::error($sformatf(
                  "too few urgent reads behind older reads of their ID: %0d, %0d with 32 beats or more",
                  behind,
                  behind_long
                  ));
  if (urgent_mix_qos < cycles / 500)
    tb_log::error($sformatf("too few bursts at AxQOS 15: %0d", urgent_mix_qos));
  if (!model.coverage.exists("older read held to the urgent bound"))
    tb_log::error("no older read of an urgent ID was checked");
endfunction

// =============================================================================
// urgent_mix
// =============================================================================

task automatic test_urgent_mix();
  /*verilator no_inline_task*/
  tb_ctrl_t        settings;
  bit       [29:0] pages      [$];
  bit       [29:0] others     [$];
  int              cycles;
  int              lend_open;
  int              urgent_pct;
  int              page_count;

  max_cycles = 600_000;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 100_000;
  if (!$value$plusargs("URGENT_PCT=%d", urgent_pct)) urgent_pct = 100;
  if (!$value$plusargs("PAGES=%d", page_count)) page_count = 8;
  settings                = qos_settings();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 0;
  start(ddr4_3200(), settings);
  if (!$value$plusargs("LEND_OPEN=%d", lend_open)) lend_open = 12;
  $display("CONFIG port 1 reads open %0d, urgent read after %0d%% of its long reads", lend_open,
           urgent_pct);

  // The model holds urgent reads to the 128-cycle budget only at these settings
  if (!model.urgent_checked) tb_log::error("the urgent bound is not checked with these settings");
  model.older_checked = 1'b1;

  // Ports 0 and 1 read their own pages, and ports 2 and 3 use a second row in
  // the banks of each. The urgent bound has no term for queued writes to the
  // lines of an urgent or lent read, so those reads must never meet a write.
  pick_pages(page_count, pages);
  for (int k = 0; k < page_count; k++) others.push_back(next_row_page(pages[k]));
  fill_pages(pages);
  fill_pages(others);
  foreach (others[i]) traffic.add_page(others[i]);
  traffic.id_count  = 6;
  traffic.max_beats = 4;
  traffic.long_pct  = 2;
  foreach (master[p]) master[p].set_pace(0, 100);
  wait_quiet(200);

  clear_row_use();
  urgent_mix_on = 1'b1;
  fork
    urgent_mix_port0(pages);
    urgent_mix_random(8);
    urgent_mix_port1(pages, lend_open, urgent_pct);
  join_none
  wait_cycles(cycles);
  urgent_mix_on = 1'b0;
  wait_cycles(2);
  wait_idle();

  urgent_mix_report(cycles);

  // A read that waits for the read limits enters late, so its bound would be longer
  if (model.coverage.exists("read waited for admission"))
    tb_log::error(
        $sformatf(
        "%0d reads waited for the read limits", model.coverage["read waited for admission"]));
endtask
