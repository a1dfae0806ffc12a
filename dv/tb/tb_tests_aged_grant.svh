// =============================================================================
// tb_tests_aged_grant.svh : aged normal lines at the port arbiter
// =============================================================================

// =============================================================================
// Arbiter watch
// =============================================================================

bit aged_watch_on;
int aged_passed;
int aged_contested;
longint aged_first_pass;

// A port holds the age of a line that waits, so the watch counts the waiting
// cycles on top of the offered age. A normal grant that passes an aged line
// older than the granted one, offered since the cycle before, breaks the rule
// of the Interface Specification, section 6.4. Sampled on the falling edge,
// when the combinational ready has settled.
task automatic aged_watch(int age_read);
  bit [NumPorts-1:0] held;
  int                age     [NumPorts];
  int                tracked [NumPorts];
  int                granted;
  bit                waiting;
  held = '0;
  while (aged_watch_on) begin
    @(negedge clk);
    granted = -1;
    foreach (age[p]) begin
      age[p] = held[p] ? tracked[p] : int'(u_dut.rd_line[p].age);
      if (u_dut.rd_line_valid[p] && u_dut.rd_line_ready[p] && !u_dut.rd_line[p].urgent) granted = p;
    end
    if (granted >= 0) begin
      waiting = 1'b0;
      foreach (age[p]) begin
        if (p == granted || !held[p] || u_dut.rd_line[p].urgent) continue;
        if (age[p] >= age_read && age[p] > age[granted]) begin
          if (aged_passed == 0) aged_first_pass = longint'(tb_log::cycle);
          aged_passed++;
        end else if (age[p] < age[granted]) begin
          waiting = 1'b1;
        end
      end
      if (waiting && age[granted] >= age_read) aged_contested++;
    end
    foreach (age[p]) begin
      held[p]    = u_dut.rd_line_valid[p] && !u_dut.rd_line_ready[p];
      tracked[p] = age[p] + 1;
    end
  end
endtask

// =============================================================================
// aged_grant
// =============================================================================

// Port 0 opens eight normal reads of 16 lines, one per ID, while ports 1 to 3
// keep 24 one-line reads open each with R always ready. The one-line reads
// go to eight rows of the same four banks, so they miss and keep the read
// queue full, and the backlog of port 0 ages at the arbiter behind them.
// Three rounds.
task automatic test_aged_grant();
  tb_ctrl_t         settings;
  bit        [29:0] pages    [$];
  bit        [29:0] rows     [$];
  bit        [29:0] line;
  bit        [29:0] step;
  tb_axi_txn        backlog  [$];
  tb_axi_txn        txn;
  int               rounds;
  int               stream;
  longint           worst;
  bit               open;

  max_cycles = 400_000;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  settings              = ctrl_defaults();
  settings.page_policy0 = seed % 3;
  settings.page_policy1 = settings.page_policy0;
  settings.age_read     = 64;
  start(ddr4_3200(), settings);

  // Backlog pages, then rows of one bank in each bank group
  pick_pages(4, pages);
  line = random_page();
  step = 30'd16 << (map.two_ranks ? 12 : 11);
  for (int k = 0; k < 8; k++)
    rows.push_back(
        (longint'(line) + longint'(k) * longint'(step) < map.capacity_lines()) ?
                     line + 30'(k) * step : line - 30'(k) * step);
  fill_pages(pages);
  fill_pages(rows);

  foreach (master[p]) master[p].set_pace(0, 100);
  aged_watch_on = 1'b1;
  fork
    aged_watch(settings.age_read);
  join_none

  stream = 0;
  worst  = 0;
  for (int round = 0; round < rounds; round++) begin
    backlog.delete();
    for (int id = 0; id < 8; id++) begin
      line    = pages[rng.below(pages.size())] + 30'(16 * rng.below(4));
      txn     = burst_txn(1'b0, {line, 6'h0}, 32, 5, BurstIncr);
      txn.id  = 8'(id);
      txn.qos = '0;
      backlog.push_back(txn);
      master[0].submit(txn);
    end

    // Missing reads until the backlog is done
    open = 1'b1;
    while (open) begin
      for (int p = 1; p < NumPorts; p++) begin
        if (master[p].outstanding() >= 24) continue;
        line = rows[rng.below(rows.size())] + 30'(rng.below(64));
        master[p].submit(line_txn(1'b0, line, '0, '1, 8'(rng.below(4))));
        stream++;
      end
      @(posedge clk);
      open = 1'b0;
      foreach (backlog[k]) if (!backlog[k].done) open = 1'b1;
    end
    foreach (backlog[k])
    if (backlog[k].t_done - backlog[k].t_entry > worst)
      worst = backlog[k].t_done - backlog[k].t_entry;
    wait_idle();
  end
  aged_watch_on = 1'b0;

  $display("MEASURE aged_grant: %0d one-line reads, backlog read at most %0d cycles from entry",
           stream, worst);
  $display(
      "MEASURE aged_grant: %0d aged grants ahead of younger waiting lines, %0d grants passing an older aged line",
      aged_contested, aged_passed);
  if (aged_passed != 0)
    tb_log::error($sformatf(
                  "%0d normal grants passed an older aged line, the first in cycle %0d",
                  aged_passed,
                  aged_first_pass
                  ));
  if (aged_contested < 50)
    tb_log::error($sformatf(
                  "load too light: %0d aged grants with younger lines waiting", aged_contested));
endtask
