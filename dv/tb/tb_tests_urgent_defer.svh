// =============================================================================
// tb_tests_urgent_defer.svh : lent reads behind normal buffer-line holders
// =============================================================================

// Normal read of another ID on the lend port, as beats from byte 32 of a line
typedef struct {
  bit [7:0] id;
  int       beats;
  int       size;
  int       offset;
} defer_holder_t;

// Submits so that the AR handshake falls in the given cycle when AR is ready
task automatic defer_submit_at(tb_axi_txn txn, longint cycle);
  while (longint'(tb_log::cycle) + 1 < cycle) @(posedge clk);
  master[LendPort].submit(txn);
  while (txn.t_addr < 0 && !txn.dropped) @(posedge clk);
endtask

// R beats of the holders between the entry and the last R beat of the urgent read
function automatic int defer_holder_beats(tb_axi_txn holders[$], tb_axi_txn urgent);
  int beats;
  beats = 0;
  foreach (holders[k])
  foreach (holders[k].rcycle[b])
  if (holders[k].rcycle[b] > urgent.t_entry && holders[k].rcycle[b] < urgent.t_done) beats++;
  return beats;
endfunction

function automatic string defer_span(tb_axi_txn txn, longint origin);
  if (txn.rcycle.size() == 0) return "none";
  return $sformatf("%0d-%0d", txn.rcycle[0] - origin, txn.rcycle[txn.rcycle.size()-1] - origin);
endfunction

// R of each directed read in cycles from the urgent entry
function automatic void defer_trace(tb_axi_txn holders[$], tb_axi_txn own[$], tb_axi_txn urgent,
                                    int beats);
  string  text;
  longint counted;
  text = "";
  foreach (holders[k])
  text = {text, $sformatf("ID %0d at %0d R %s, ", holders[k].id, holders[k].t_addr - urgent.t_entry,
                          defer_span(holders[k], urgent.t_entry))};
  foreach (own[k])
  text = {text, $sformatf("ID 0 %0d lines R %s, ", own[k].lines(), defer_span(own[k], urgent.t_entry))};
  counted = urgent.t_done - urgent.t_entry - (urgent.stall_done - urgent.stall_mark);
  tb_log::info($sformatf("urgent read %0d cycles from entry, bound %0d, %0d holder beats, %s", counted,
                         urgent.bound, beats, text));
endfunction

// =============================================================================
// One round
// =============================================================================

// The normal holders take their AR first. Normal reads of ID 0 of 2, 1 and
// 32 lines follow 19, 22 and 26 cycles after the first holder, and a one-line
// urgent read of ID 0 follows urgent_at cycles after it, so the holders and
// the reads of ID 0 together ask for every buffer line of the port. A holder
// starts on R once 12 of its lines are read, so the urgent read comes soon
// after the 32-line read to enter while the holder still waits.
task automatic defer_round(bit [29:0] pages[$], defer_holder_t shape[$], int urgent_at,
                           ref tb_axi_txn urgent[$], ref int held, ref int worst_beats);
  int            lines  [3] = '{2, 1, 32};
  int            offsets[3] = '{19, 22, 26};
  bit     [29:0] page;
  tb_axi_txn     holders[$];
  tb_axi_txn     own    [$];
  tb_axi_txn     txn;
  longint        first;
  int            span;
  int            beats;
  bit            waiting;

  // Holders
  first = -1;
  foreach (shape[k]) begin
    span = (32 + (1 << shape[k].size) * shape[k].beats + 63) / 64;
    page = pages[rng.below(pages.size())];
    txn  = burst_txn(1'b0, {page + 30'(rng.below(65 - span)), 6'h20}, shape[k].beats,
                     shape[k].size, BurstIncr);
    txn.id  = shape[k].id;
    txn.qos = QosNormal;
    holders.push_back(txn);
    if (first < 0) begin
      master[LendPort].submit(txn);
      while (txn.t_addr < 0 && !txn.dropped) @(posedge clk);
      first = txn.t_addr;
    end else begin
      defer_submit_at(txn, first + shape[k].offset);
    end
  end

  // Normal reads of ID 0, then the urgent read
  foreach (lines[k]) begin
    txn = lend_read(pages, lines[k], 8'h0, QosNormal);
    own.push_back(txn);
    defer_submit_at(txn, first + offsets[k]);
  end
  txn = lend_read(pages, 1, 8'h0, QosUrgent);
  urgent.push_back(txn);
  defer_submit_at(txn, first + urgent_at);
  while (txn.t_entry < 0 && !txn.dropped) @(posedge clk);

  // A holder has not started on R and the 32-line read is open at the entry
  waiting = 1'b0;
  foreach (holders[k]) if (holders[k].rdata.size() == 0) waiting = 1'b1;
  if (waiting && !own[2].done) held++;

  lend_wait_all(holders);
  lend_wait_all(own);
  wait_txn(txn);
  beats = defer_holder_beats(holders, txn);
  if (beats > worst_beats) worst_beats = beats;
  defer_trace(holders, own, txn, beats);
endtask

// =============================================================================
// urgent_defer, urgent_defer_ilo, urgent_defer_two, urgent_defer_narrow
// =============================================================================

task automatic test_urgent_defer(string name, bit interleave_off, int holder_count,
                                 bit narrow = 1'b0);
  /*verilator no_inline_task*/
  bit            [29:0] pages      [$];
  tb_axi_txn            urgent     [$];
  defer_holder_t        shape      [$];
  int                   rounds;
  int                   urgent_at;
  int                   held;
  int                   worst_beats;

  // 29 lines of ID 7 in 32-byte or 8-byte beats, or 14 lines of ID 7 and 15
  // of ID 6
  if (holder_count == 2) begin
    shape.push_back('{id: 8'h7, beats: 26, size: 5, offset: 0});
    shape.push_back('{id: 8'h6, beats: 28, size: 5, offset: 6});
  end else if (narrow) begin
    shape.push_back('{id: 8'h7, beats: 228, size: 3, offset: 0});
  end else begin
    shape.push_back('{id: 8'h7, beats: 56, size: 5, offset: 0});
  end

  lend_start(interleave_off, 1'b1, 8, pages);
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 16;
  if (!$value$plusargs("URGENT_AT=%d", urgent_at)) urgent_at = 40;
  lend_urgent_load(pages);
  held        = 0;
  worst_beats = 0;
  for (int round = 0; round < rounds; round++)
    defer_round(pages, shape, urgent_at, urgent, held, worst_beats);
  lend_stop_load();

  $display("MEASURE %s holder beats on R while the urgent read was open: max %0d", name,
           worst_beats);
  lend_report(name, urgent, held,
              "a holder not started on R and the 32-line read open at the urgent entry");
endtask
