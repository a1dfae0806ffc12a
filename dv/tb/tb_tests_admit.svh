// =============================================================================
// tb_tests_admit.svh : read admission within the read limits of a port
// =============================================================================

localparam int AdmitPort = 1;

bit admit_load_on;

// =============================================================================
// Common steps
// =============================================================================

task automatic admit_start(int page_count, ref bit [29:0] pages[$]);
  max_cycles = 1_500_000;
  start(ddr4_3200(), qos_settings());
  pick_pages(page_count, pages);
  fill_pages(pages);
  wait_quiet(200);
endtask

function automatic tb_axi_txn admit_read(bit [29:0] pages[$], bit [7:0] id, bit [3:0] qos);
  bit [29:0] line;
  line = pages[rng.below(pages.size())] + 30'(rng.below(64));
  return qos_read(line, 1, id, qos);
endfunction

// The check itself runs in the master of every port
task automatic admit_report(string name);
  longint longest;
  int     count;
  int     waited;
  longest = 0;
  count   = 0;
  foreach (master[p]) begin
    master[p].end_ar_late();
    if (master[p].ar_late_max > longest) longest = master[p].ar_late_max;
    count += master[p].ar_late_count;
  end
  waited = model.coverage.exists("read waited for admission") ?
      model.coverage["read waited for admission"] : 0;
  $display("MEASURE %s AR refused beyond the read limits: %0d times, longest %0d cycles", name,
           count, longest);
  $display("MEASURE %s reads that waited for the read limits: %0d", name, waited);
  report_dfi_use(name);
endtask

// =============================================================================
// admit_at_limit
// =============================================================================

// With RREADY low at most the one burst in the R output register is freed,
// so the read beyond a limit is accepted and then waits in the port
task automatic admit_limit_case(string what, tb_axi_txn fill[$], tb_axi_txn over,
                                tb_axi_txn behind);
  tb_axi_txn all[$];
  master[AdmitPort].set_pace(0, 0);
  foreach (fill[k]) master[AdmitPort].submit(fill[k]);
  master[AdmitPort].submit(over);
  master[AdmitPort].submit(behind);
  wait_cycles(300);
  if (over.t_addr < 0)
    tb_log::error($sformatf("%s: the read beyond the limit was not accepted", what));
  $display("RESULT %s: read beyond the limit accepted in cycle %0d, next read %s", what,
           over.t_addr, behind.t_addr < 0 ? "held" : "accepted");

  master[AdmitPort].set_pace(0, 100);
  all = fill;
  all.push_back(over);
  all.push_back(behind);
  foreach (all[k]) wait_txn(all[k]);
  wait_cycles(50);
endtask

task automatic test_admit_at_limit();
  /*verilator no_inline_task*/
  bit        [29:0] pages  [$];
  tb_axi_txn        fill   [$];
  tb_axi_txn        over;
  tb_axi_txn        behind;

  admit_start(2, pages);

  // Normal burst limit
  for (int k = 0; k < master[AdmitPort].normal_bursts; k++)
    fill.push_back(admit_read(pages, 8'(k % 7), QosNormal));
  over   = admit_read(pages, 8'h0, QosNormal);
  behind = admit_read(pages, 8'h1, QosUrgent);
  admit_limit_case("normal bursts", fill, over, behind);

  // Normal ID limit, with the eighth ID held before only by an urgent read
  fill.delete();
  for (int k = 0; k < 7; k++) fill.push_back(admit_read(pages, 8'(k), QosNormal));
  fill.push_back(admit_read(pages, 8'h7, QosUrgent));
  over   = admit_read(pages, 8'h7, QosNormal);
  behind = admit_read(pages, 8'h0, QosNormal);
  admit_limit_case("normal IDs", fill, over, behind);

  // Urgent burst limit
  fill.delete();
  for (int k = 0; k < master[AdmitPort].urgent_bursts; k++) begin
    if (k < master[AdmitPort].normal_bursts) over = admit_read(pages, 8'(k % 7), QosNormal);
    else over = admit_read(pages, 8'h7, QosUrgent);
    fill.push_back(over);
  end
  over   = admit_read(pages, 8'h0, QosUrgent);
  behind = admit_read(pages, 8'h1, QosUrgent);
  admit_limit_case("urgent bursts", fill, over, behind);

  admit_report("admit_at_limit");
endtask

// =============================================================================
// admit_lend_pairs
// =============================================================================

// A 64-line normal read of ID 0 at the start of a page, then 40 pairs of a
// one-line normal read and a one-line AxQOS 15 read of IDs 1 to 6 in turn.
// The urgent reads lend their class to the normal reads of their IDs, which
// complete while the long read is still being split.
task automatic admit_pairs_round(bit [29:0] page, bit [29:0] others[$], ref int behind);
  tb_axi_txn       long_read;
  tb_axi_txn       reads      [$];
  bit        [7:0] id;
  int              done_early;

  long_read = qos_read(page, 64, 8'h0, QosNormal);
  master[AdmitPort].submit(long_read);
  for (int pair = 0; pair < 40; pair++) begin
    id = 8'(1 + pair % 6);
    reads.push_back(admit_read(others, id, QosNormal));
    reads.push_back(admit_read(others, id, QosUrgent));
  end
  foreach (reads[k]) master[AdmitPort].submit(reads[k]);
  wait_txn(long_read);

  done_early = 0;
  foreach (reads[k]) if (reads[k].done && reads[k].t_done < long_read.t_done) done_early++;
  if (done_early > behind) behind = done_early;
  foreach (reads[k]) wait_txn(reads[k]);
endtask

task automatic test_admit_lend_pairs();
  /*verilator no_inline_task*/
  bit [29:0] pages  [$];
  bit [29:0] others [$];
  int        rounds;
  int        behind;

  admit_start(4, pages);
  others = pages[1:$];
  master[AdmitPort].set_pace(0, 100);
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
  behind = 0;
  for (int round = 0; round < rounds; round++) begin
    admit_pairs_round(pages[0], others, behind);
    wait_cycles(rng.range(20, 200));
  end
  admit_report("admit_lend_pairs");

  // More bursts must complete behind the long read than the normal limit
  $display("MEASURE admit_lend_pairs short reads completed before the 64-line read: most %0d",
           behind);
  if (behind < master[AdmitPort].normal_bursts)
    tb_log::error($sformatf(
                  "at most %0d short reads completed before the 64-line read, fewer than %0d",
                  behind,
                  master[AdmitPort].normal_bursts
                  ));
endtask

// =============================================================================
// admit_rand
// =============================================================================

// Port 1 keeps more reads open than its limits take: long normal reads,
// one-line normal reads and urgent reads over shared IDs, so that urgent
// reads lend their class to normal reads of their IDs
task automatic admit_rand_port(bit [29:0] pages[$], int max_open);
  tb_axi_txn        txn;
  bit        [29:0] page;
  bit        [ 7:0] id;
  int               lines;
  int               pick;
  while (admit_load_on) begin
    if (master[AdmitPort].reads_open < max_open) begin
      page  = pages[rng.below(pages.size())];
      id    = 8'(rng.below(8));
      pick  = rng.below(100);
      lines = (pick < 6) ? rng.range(16, 64) : (pick < 60) ? rng.range(1, 2) : 1;
      page += 30'(rng.below(65 - lines));
      if (pick < 60) txn = qos_read(page, lines, id, 4'(rng.below(12)));
      else txn = qos_read(page, lines, id, 4'(rng.range(12, 15)));
      master[AdmitPort].submit(txn);
    end
    @(posedge clk);
  end
endtask

// The other ports run random bursts of the pool
task automatic admit_rand_others(int max_open);
  tb_axi_txn txn;
  while (admit_load_on) begin
    foreach (master[p]) begin
      if (p != AdmitPort && master[p].outstanding() < max_open) begin
        txn = traffic.make(p);
        if (txn != null) master[p].submit(txn);
      end
    end
    @(posedge clk);
  end
endtask

task automatic test_admit_rand();
  /*verilator no_inline_task*/
  bit [29:0] pages  [$];
  int        cycles;

  admit_start(8, pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  traffic.id_count = 8;
  traffic.long_pct = 2;
  foreach (master[p]) master[p].set_pace(rng.range(0, 10), rng.range(60, 100));
  master[AdmitPort].set_pace(rng.range(0, 4), rng.range(90, 100));
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 40000;

  admit_load_on = 1'b1;
  fork
    admit_rand_port(pages, 48);
    admit_rand_others(8);
  join_none
  wait_cycles(cycles);
  admit_load_on = 1'b0;
  wait_cycles(2);
  wait_idle();

  admit_report("admit_rand");
  if (!model.coverage.exists("read waited for admission"))
    tb_log::error("no read waited for the read limits");
endtask
