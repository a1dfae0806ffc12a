// =============================================================================
// tb_tests_corner.svh : replayed REF, promoted reads, reset in recovery
// =============================================================================

// =============================================================================
// alert_ref_sre_2x, alert_ref_sre_4x
// =============================================================================

// REF commands to the rank on the DFI after cycle from, up to and with through
function automatic int dfi_refs(int rank, longint from, longint through);
  int refs;
  refs = 0;
  foreach (u_mon.log_cmds[i]) begin
    if (u_mon.log_cmds[i].cycle <= from) continue;
    if (u_mon.log_cmds[i].cycle > through) break;
    if (u_mon.log_cmds[i].cmd.kind == CmdRef && u_mon.log_cmds[i].cmd.rank == rank) refs++;
  end
  return refs;
endfunction

// Cycles of the REF commands of the rank after a cycle, relative to it
function automatic string ref_offsets(int rank, longint from);
  longint times[$];
  string  text;
  times = watch_times[rank][CmdRef];
  text  = "";
  foreach (times[i])
    if (times[i] > from) text = {text, $sformatf("%s+%0d", text == "" ? "" : " ", times[i] - from)};
  return text == "" ? "none" : text;
endfunction

// Waits until the rank has had no REF for the given cycles
task automatic wait_ref_settled(int rank, int settle, int limit);
  int     seen;
  int     still;
  int     waited;
  seen   = u_phy.cmd_count(rank, CmdRef);
  still  = 0;
  waited = 0;
  while (still < settle && waited < limit) begin
    @(posedge clk);
    if (u_phy.cmd_count(rank, CmdRef) != seen) still = 0;
    else still++;
    seen = u_phy.cmd_count(rank, CmdRef);
    waited++;
  end
endtask

// One rank is idle, so it takes each REF when due, while the other is kept
// busy. The REF of the idle rank is followed within three cycles by a
// command to the busy rank that carries a parity error, so the REF lies in
// the alert window while its own device has executed it. Recovery sends it
// again and the device takes it twice. The rank then enters self-refresh
// when the device count owes extra REF commands and the count without the
// replays does not, and the device model checks that the extras follow the
// SRX.
task automatic test_alert_ref_sre(int mode);
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages         [$];
  bit           [29:0] lines         [$];
  tb_daddr_t           where;
  int                  doubles       [2];
  int                  errors_before [2];
  longint              ref_cycle;
  longint              sample;
  longint              counted_at;
  longint              srx_at;
  int                  refs_seen;
  int                  sre_seen;
  int                  srx_seen;
  int                  refs_at_srx;
  int                  rank;
  int                  window;
  int                  interval;
  int                  alerts;
  int                  rounds;
  int                  aimed;
  int                  replays;
  int                  count_at_sre;
  int                  extras;
  int                  waited;
  bit                  owes;
  bit                  reached;

  max_cycles       = 2_000_000;
  cfg              = maint_cfg(mode, 12480, 1'b1);
  settings         = ctrl_defaults();
  settings.pull_in = 0;
  window           = 12;
  alert_start_window(cfg, settings, window);
  interval = cfg.refi / mode / 4;
  pick_rank_pages(3, pages);
  page_lines(pages, lines);
  fill_pages(pages);
  traffic.write_pct = 50;
  set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
  watch_begin();

  foreach (doubles[r]) doubles[r] = 0;
  alerts = 0;
  rounds = 0;
  aimed  = 0;
  while (aimed < 3 && rounds < 12) begin
    rounds++;
    u_mon.log_cmds.delete();

    // Dense traffic on the other rank until the next REF of this one
    rank = rounds % 2;
    traffic.pages.delete();
    foreach (pages[i]) begin
      where = map.decode(pages[i]);
      if (where.rank != rank) traffic.add_page(pages[i]);
    end
    foreach (master[p]) master[p].set_pace(0, 100);
    alert_traffic_on = 1'b1;
    fork
      alert_random_traffic(4'b1111, 8);
    join_none
    refs_seen = u_phy.cmd_count(rank, CmdRef);
    waited    = 0;
    while (u_phy.cmd_count(rank, CmdRef) == refs_seen && waited < 2 * interval) begin
      @(negedge clk);
      #1;
      waited++;
    end
    if (u_phy.cmd_count(rank, CmdRef) == refs_seen) begin
      tb_log::error($sformatf("round %0d: idle rank %0d took no REF within %0d cycles", rounds,
                              rank, waited));
      alert_stop_traffic();
      break;
    end
    ref_cycle = -1;
    foreach (u_mon.log_cmds[i])
      if (u_mon.log_cmds[i].cmd.kind == CmdRef && u_mon.log_cmds[i].cmd.rank == rank)
        ref_cycle = u_mon.log_cmds[i].cycle;
    foreach (errors_before[r]) errors_before[r] = u_phy.rank[r].parity_errors;
    u_phy.corrupt_parity_from(CmdAny, 4 * ref_cycle + 4 * rng.range(2, 3));

    // Recovery, then the replays of each rank whose device saw no parity error
    wait_alert(alerts + 1, 4000, sample);
    if (sample < 0) begin
      alert_stop_traffic();
      break;
    end
    alerts++;
    wait_alert_count(alerts);
    counted_at = longint'(tb_log::cycle);
    alert_stop_traffic();
    replays = 0;
    for (int r = 0; r < 2; r++) begin
      if (u_phy.rank[r].parity_errors != errors_before[r]) continue;
      if (dfi_refs(r, sample + 1 - window, sample + 2) == 0) continue;
      doubles[r] += dfi_refs(r, sample + 2, counted_at);
      if (r == rank) replays = dfi_refs(r, sample + 2, counted_at);
    end
    $display("RESULT round %0d: REF to rank %0d in cycle S - %0d, alert in cycle %0d, %0d REF replayed to it",
             rounds, rank, sample - ref_cycle, sample, replays);

    // Self-refresh once the device count owes extras and the count without
    // the replays does not
    reached = 1'b0;
    for (int step = 0; step < 2 * mode + 2; step++) begin
      wait_ref_settled(rank, model.rfc_cycles + 32, 2 * interval);
      count_at_sre = u_phy.rank[rank].fgr_refs;
      if (count_at_sre % mode != 0 && (count_at_sre - doubles[rank]) % mode == 0) begin
        reached = 1'b1;
        break;
      end
      if (doubles[rank] == 0) break;
      refs_seen = u_phy.cmd_count(rank, CmdRef);
      waited    = 0;
      while (u_phy.cmd_count(rank, CmdRef) == refs_seen && waited < 2 * interval) begin
        @(posedge clk);
        waited++;
      end
    end
    sre_seen = u_phy.cmd_count(rank, CmdSre);
    set_power(16'hFFFF, 32, 1'b0, 1'b1);
    wait_sleep(2'b11, 4 * interval, waited);
    if (waited < 0) tb_log::error($sformatf("round %0d: the ranks never reported sleep", rounds));
    if (u_phy.cmd_count(rank, CmdSre) == sre_seen) begin
      tb_log::error($sformatf("round %0d: no SRE to rank %0d", rounds, rank));
      break;
    end
    count_at_sre = u_phy.rank[rank].fgr_refs;
    owes         = u_phy.rank[rank].sre_owes;
    if (owes && (count_at_sre - doubles[rank]) % mode == 0) aimed++;
    $display("RESULT round %0d: rank %0d entered SR after %0d REF taken by the device since its last SRX, %0d of them replays, device owes extras %0d",
             rounds, rank, count_at_sre, doubles[rank], owes);
    wait_cycles(rng.range(100, 600));

    // Wake, then tXS and the extras tRFC apart within one interval
    srx_seen    = u_phy.cmd_count(rank, CmdSrx);
    refs_at_srx = u_phy.cmd_count(rank, CmdRef);
    set_power(16'hFFFF, 16'hFFFF, 1'b0, 1'b0);
    waited = 0;
    while (u_phy.cmd_count(rank, CmdSrx) == srx_seen && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    srx_at = longint'(tb_log::cycle);

    // The device model fails the missing extras one interval after SRX, so
    // the REF commands are printed just before that
    wait_cycles(cfg.xs / 4 + mode * model.rfc_cycles + interval - 8);
    extras = u_phy.cmd_count(rank, CmdRef) - refs_at_srx;
    $display("MEASURE %0dx round %0d: rank %0d took %0d REF in the %0d cycles after SRX (%s)", mode,
             rounds, rank, extras, longint'(tb_log::cycle) - srx_at, ref_offsets(rank, srx_at));
    wait_cycles(24);
    if (u_phy.extra_refresh_owed(rank) != 0)
      tb_log::error($sformatf(
                    "round %0d: rank %0d still owes %0d extra REF after SRX, device count %0d at SRE with %0d replayed REF",
                    rounds,
                    rank,
                    u_phy.extra_refresh_owed(rank),
                    count_at_sre,
                    doubles[rank]
                    ));
    if (!reached)
      $display("RESULT round %0d: the device count never owed extras that the count without replays did not",
               rounds);
    foreach (doubles[r]) doubles[r] = 0;
  end

  wait_cycles(2 * interval);
  check_lines(lines);
  check_refresh_totals();
  check_alert_end(alerts, alerts);
  $display("MEASURE %0dx mode: %0d rounds, %0d SRE after a replayed REF that only the device count owed extras for",
           mode, rounds, aimed);
  if (aimed == 0)
    tb_log::error("no SRE followed a replayed REF with a device count that owes extras");
endtask

// =============================================================================
// urgent_promote
// =============================================================================

// Key of a line in the DFI log
function automatic longint cas_key(int rank, int bg, int ba, int row, int col);
  return (longint'(rank & 1) << 32) | (longint'(bg & 3) << 30) | (longint'(ba & 3) << 28) |
      (longint'(row & 'h3ffff) << 10) | longint'(col & 'h3ff);
endfunction

// Cycles of the read CAS commands on the DFI, per line
function automatic void read_cas_cycles(ref longint cycles[longint][$]);
  int      open_row[2][16];
  tb_cmd_t cmd;
  foreach (u_mon.log_cmds[i]) begin
    cmd = u_mon.log_cmds[i].cmd;
    if (cmd.kind == CmdAct) open_row[cmd.rank & 1][4*cmd.bg+cmd.ba] = cmd.row;
    if (!is_read(cmd.kind)) continue;
    cycles[cas_key(cmd.rank, cmd.bg, cmd.ba, open_row[cmd.rank&1][4*cmd.bg+cmd.ba], cmd.col)]
        .push_back(u_mon.log_cmds[i].cycle);
  end
endfunction

// One urgent read of port 3 and the normal reads of its line that go ahead
typedef struct {
  tb_axi_txn urgent;
  tb_axi_txn normal[$];
  int        delay;
} promote_pair_t;

// The urgent_bound load with every urgent line first read by one or two of
// the write ports in the normal class. The urgent read is sent a few cycles
// after those reads entered their port tables, so it finds them queued and
// lends them its class. Every urgent read is held to its bound from the
// model, whose L_U counts the reads promoted by a line.
task automatic test_urgent_promote();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit                  open_page;
  bit           [29:0] line;
  promote_pair_t       staged    [$];
  promote_pair_t       sent      [$];
  promote_pair_t       pair;
  tb_axi_txn           txn;
  tb_daddr_t           where;
  longint              cas_at    [longint][$];
  longint              line_cas  [$];
  longint              key;
  longint              first_cas;
  int                  ports     [$];
  int                  cycles;
  int                  writes_open;
  int                  ready;
  int                  queued;
  int                  outstanding;
  int                  normals;
  int                  over;
  int                  plain;
  longint              latency;
  longint              worst;
  longint              worst_plain;
  longint              worst_bound;
  longint              margin;
  longint              bound_max;

  open_page               = $test$plusargs("OPEN_PAGE");
  cfg                     = ddr4_3200();
  cfg.check_refresh       = 1;
  settings                = ctrl_defaults();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 3;
  settings.page_policy0   = open_page ? 0 : 1;
  start(cfg, settings);
  if (!model.urgent_checked) tb_log::error("the urgent bound is not checked with these settings");
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 8 * cfg.refi / 4;
  if (!$value$plusargs("WRITES_OPEN=%d", writes_open)) writes_open = 64;
  foreach (master[p]) begin
    master[p].set_pace(0, 100);
    master[p].aw_late = 0;
  end
  u_mon.log_cmds.delete();
  u_mon.log_on = 1'b1;

  for (int cycle = 0; cycle < cycles; cycle++) begin
    offer_writes(writes_open);

    // New line with its normal reads on distinct write ports
    if (master[3].outstanding() + staged.size() < 4) begin
      line = random_line();
      if (!model.known(line) && !model.owners.exists(line)) place_line(line);
      if (!model.owners.exists(line)) begin
        pair.urgent = line_txn(1'b0, line, '0, '1, 8'(rng.below(4)));
        pair.normal.delete();
        pair.delay = rng.range(2, 12);
        ports      = '{0, 1, 2};
        ports.shuffle();
        normals = 1 + rng.below(2);
        for (int k = 0; k < normals; k++) begin
          txn     = line_txn(1'b0, line, '0, '1, 8'(4 + rng.below(4)));
          txn.qos = '0;
          master[ports[k]].submit(txn);
          pair.normal.push_back(txn);
        end
        staged.push_back(pair);
      end
    end

    // Urgent read once the normal reads of its line are in
    for (int i = 0; i < staged.size(); i++) begin
      pair  = staged[i];
      ready = 1;
      foreach (pair.normal[k])
        if (pair.normal[k].t_entry < 0 || longint'(tb_log::cycle) < pair.normal[k].t_entry + pair.delay)
          ready = 0;
      if (ready) begin
        master[3].submit(pair.urgent);
        sent.push_back(pair);
        staged.delete(i);
        i--;
      end
    end
    @(posedge clk);
  end
  foreach (staged[i]) begin
    master[3].submit(staged[i].urgent);
    sent.push_back(staged[i]);
  end
  wait_idle();
  u_mon.log_on = 1'b0;
  read_cas_cycles(cas_at);

  // Bound of each urgent read, from the model. A normal read counts as queued
  // when its line had no read CAS on the DFI between its entry and the entry
  // of the urgent read.
  queued      = 0;
  outstanding = 0;
  over        = 0;
  plain       = 0;
  worst_plain = 0;
  worst       = 0;
  worst_bound = 0;
  margin      = 1 << 30;
  bound_max   = 0;
  foreach (sent[i]) begin
    pair = sent[i];
    txn  = pair.urgent;
    if (!txn.done) continue;
    where     = map.decode(txn.addr[35:6]);
    key       = cas_key(where.rank, where.bg, where.ba, where.row, 8 * where.col);
    first_cas = -1;
    if (cas_at.exists(key)) line_cas = cas_at[key];
    else line_cas.delete();
    foreach (line_cas[c]) begin
      if (line_cas[c] >= pair.normal[0].t_entry) begin
        first_cas = line_cas[c];
        break;
      end
    end
    if (first_cas > txn.t_entry) queued++;
    foreach (pair.normal[k]) begin
      if (pair.normal[k].t_done > txn.t_entry) begin
        outstanding++;
        break;
      end
    end
    if (txn.bound < 0) begin
      tb_log::error($sformatf("no urgent bound applied to %s", txn.text()));
      continue;
    end
    latency = txn.t_done - txn.t_entry;
    if (latency > worst) begin
      worst       = latency;
      worst_bound = txn.bound;
    end
    if (txn.bound > bound_max) bound_max = txn.bound;
    if (txn.bound - latency < margin) margin = txn.bound - latency;
    if (latency > txn.bound) begin
      over++;
      if (over <= 4)
        tb_log::error($sformatf("urgent read took %0d cycles from entry, bound %0d: %s", latency,
                                txn.bound, txn.text()));
    end
    if (txn.bound == model.urgent_bound) begin
      plain++;
      if (latency > worst_plain) worst_plain = latency;
    end
  end

  $display("MEASURE urgent reads behind a normal read of their line: %0d of %0d with it still queued at entry, %0d with it outstanding (%s page policy)",
           queued, sent.size(), outstanding, open_page ? "open" : "closed");
  $display("MEASURE urgent read entry to last R: max %0d cycles (bound %0d there), largest bound %0d, least margin %0d, %0d over their bound",
           worst, worst_bound, bound_max, margin, over);
  $display("MEASURE urgent reads with the plain bound of %0d cycles: %0d, max %0d cycles",
           model.urgent_bound, plain, worst_plain);
  $display("MEASURE urgent reads with promoted reads counted in L_U: %0d, %0d promoted lines in all",
           model.urgent_promoted_reads, model.urgent_promoted_lines);
  if (queued == 0) tb_log::error("no urgent read found a normal read of its line still queued");
  if (model.urgent_promoted_reads == 0) tb_log::error("no promoted read was counted in L_U");
endtask

// =============================================================================
// reset_in_recovery
// =============================================================================

// Reset falls at a random point of an alert recovery under four-port traffic.
// The masters fail any R or B that arrives for a request dropped by the
// reset, and the ports must serve checked traffic after a new init.
task automatic test_reset_in_recovery();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] pages     [$];
  bit           [29:0] line;
  tb_apb_op            first_op;
  tb_axi_txn           first;
  longint              sample;
  longint              release_cycle;
  int                  delay;
  int                  open;
  bit           [31:0] value;

  max_cycles            = 400_000;
  cfg                   = ddr4_3200();
  cfg.two_ranks         = 1;
  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  settings.page_policy1 = 0;
  alert_start(cfg, settings);
  pick_rank_pages(3, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  traffic.write_pct = 50;

  // Full load, then a parity error on a CAS
  foreach (master[p]) master[p].set_pace(0, 100);
  alert_traffic_on = 1'b1;
  fork
    alert_random_traffic(4'b1111, 12);
  join_none
  wait_cycles(rng.range(300, 900));
  u_phy.corrupt_parity_next(rng.chance(50) ? CmdWr : CmdRd, rng.below(4));
  wait_alert(1, 20000, sample);
  if (sample < 0) finish_test();

  // Reset inside the recovery, which lasts about 100 cycles from the sample
  delay = rng.range(1, 90);
  wait_cycles(delay);
  open = 0;
  foreach (master[p]) open += master[p].outstanding();
  reg_read(RegAlertCnt, value);
  $display("RESULT reset %0d cycles after the alert sample, %0d requests open, ALERT_CNT %0d",
           delay, open, value);
  if (value != 0) tb_log::error("the recovery had already ended when reset fell");
  alert_traffic_on = 1'b0;
  #(Settle);
  rst_n = 1'b0;
  wait_cycles(2);
  model.reset();
  wait_cycles(10);

  // APB from the first cycle after reset, AXI held until init
  #(Settle);
  rst_n         = 1'b1;
  release_cycle = longint'(tb_log::cycle);
  first_op      = new();
  first_op.addr = RegAlertCnt;
  apb.queue.push_back(first_op);
  line  = pages[0] + 30'(rng.below(64));
  first = line_txn(1'b1, line, rng.bits512(), '1, 8'h2);
  master[1].submit(first);
  while (!first_op.done) @(posedge clk);
  if (first_op.slverr || first_op.rdata != 0 || first_op.t_access != release_cycle + 1)
    tb_log::error($sformatf(
                  "first APB read after reset: ALERT_CNT %0d, pslverr %0d, cycle %0d, expected 0 in cycle %0d",
                  first_op.rdata,
                  first_op.slverr,
                  first_op.t_access,
                  release_cycle + 1
                  ));
  if (first.t_addr >= 0) tb_log::error("AXI accepted a burst before init");

  program_and_init(dram_cfg, ctrl);
  wait_txn(first);
  run_txn(2, line_txn(1'b0, line, '0, '1, 8'h5));
  reg_read(RegStatus, value);
  if (value[3]) tb_log::error("STATUS.fatal set after reset");

  // Every port after reset, data checked against the new image
  traffic.pages.delete();
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  random_pace(10, 60);
  run_random(4'b1111, 120, 12);
  wait_quiet(200);
  reg_expect(RegAlertCnt, 32'h0, "ALERT_CNT after reset and traffic");
  $display("MEASURE %0d reads and %0d writes checked after a reset %0d cycles into a recovery",
           model.reads_checked, model.writes_checked, delay);
endtask

// =============================================================================
// urgent_write_tie
// =============================================================================

// Urgent writes of one bank, each to its own row, keep write mode busy for
// about 23 cycles per write. An urgent read of another bank group then meets
// them at the same class level.
task automatic test_urgent_write_tie();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] line;
  tb_axi_txn           reads     [$];
  tb_axi_txn           txn;
  int                  rounds;
  int                  bank;
  int                  row;
  int                  over;
  longint              latency;
  longint              worst;
  longint              worst_bound;
  longint              margin;

  cfg                     = ddr4_3200();
  settings                = ctrl_defaults();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 2;
  start(cfg, settings);
  if (!model.urgent_checked) tb_log::error("the urgent bound is not checked with these settings");
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 16;
  master[2].set_pace(0, 100);
  master[2].aw_late = 0;

  row = 200;
  for (int round = 0; round < rounds; round++) begin
    bank = round % 4;

    // Twelve urgent writes, one row each
    for (int k = 0; k < 12; k++) begin
      line = line_at(0, 0, bank, row, k % 8);
      row++;
      master[2].submit(line_txn(1'b1, line, rng.bits512(), '1, 8'h0));
    end

    // One urgent read while the writes drain
    wait_cycles(rng.range(20, 60));
    line = line_at(0, 1 + rng.below(3), rng.below(4), 100 + round, rng.below(8));
    preset_line(line);
    txn = line_txn(1'b0, line, '0, '1, 8'h1);
    master[2].submit(txn);
    reads.push_back(txn);

    // A B returns at queue entry, so the drain is waited out on the DFI
    wait_idle();
    wait_quiet(40);
  end

  // The model holds each read to its bound, this only sums them up
  over        = 0;
  worst       = 0;
  worst_bound = 0;
  margin      = 1 << 30;
  foreach (reads[i]) begin
    if (!reads[i].done) begin
      tb_log::error($sformatf("urgent read not completed: %s", reads[i].text()));
      continue;
    end
    latency = reads[i].t_done - reads[i].t_entry;
    if (latency > worst) begin
      worst       = latency;
      worst_bound = reads[i].bound;
    end
    if (reads[i].bound - latency < margin) margin = reads[i].bound - latency;
    if (latency > reads[i].bound) over++;
  end
  $display("MEASURE urgent reads beside urgent writes: max %0d cycles from entry (bound %0d there) over %0d reads, least margin %0d, %0d over their bound",
           worst, worst_bound, reads.size(), margin, over);
endtask
