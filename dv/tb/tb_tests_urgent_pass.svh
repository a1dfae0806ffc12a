// =============================================================================
// tb_tests_urgent_pass.svh : urgent read behind a burst that passed another
// =============================================================================

localparam int PassPort = 1;
localparam bit [7:0] PassNormalId = 8'h5;
localparam bit [7:0] PassUrgentId = 8'h1;
localparam bit [7:0] PassBurstId = 8'h2;

// A line on the DFI reaches R within the 14 cycles that the urgent budget
// gives from CAS to the first R beat
localparam int PassReturnCycles = 14;

typedef struct {
  tb_axi_txn normal;
  tb_axi_txn urgent;
  tb_axi_txn burst;
  longint    refresh;
  longint    urgent_rd;
} pass_round_t;

// =============================================================================
// Common steps
// =============================================================================

function automatic bit [29:0] pass_page(int rank, int bank);
  bit        [29:0] page;
  tb_daddr_t        where;
  do begin
    page  = random_page();
    where = map.decode(page);
  end while (where.rank != rank || where.ba != bank);
  return page;
endfunction

// Waits for a REF to rank 0 that follows the previous one by more than half
// an interval. A REF pulled in after an idle spell can be followed by
// another one tRFC later, which would hold the urgent read twice as long.
task automatic pass_wait_refresh(output longint cycle);
  longint count;
  longint last;
  last = longint'(tb_log::cycle);
  forever begin
    count = model.ref_count[0];
    while (model.ref_count[0] == count) @(posedge clk);
    cycle = longint'(tb_log::cycle);
    if (cycle - last > dram_cfg.refi / 8) break;
    last = cycle;
  end
endtask

// First RD or RDA of the line in the DFI log, -1 if none
function automatic longint pass_read_cycle(bit [29:0] line);
  tb_daddr_t where;
  tb_cmd_t   cmd;
  where = map.decode(line);
  foreach (u_mon.log_cmds[i]) begin
    cmd = u_mon.log_cmds[i].cmd;
    if (cmd.kind != CmdRd && cmd.kind != CmdRda) continue;
    if (cmd.rank == where.rank && cmd.bg == where.bg && cmd.ba == where.ba &&
        cmd.col / 8 == where.col)
      return u_mon.log_cmds[i].cycle;
  end
  return -1;
endfunction

function automatic int beats_after(tb_axi_txn txn, longint cycle);
  int beats;
  beats = 0;
  foreach (txn.rcycle[b]) if (txn.rcycle[b] > cycle) beats++;
  return beats;
endfunction

function automatic longint pass_latency(tb_axi_txn txn);
  return txn.t_done - txn.t_entry - (txn.stall_done - txn.stall_mark);
endfunction

// =============================================================================
// One round
// =============================================================================

// A REF to rank 0 starts the round. N, a normal 64-line read of rank 1, takes
// R, then A, a one-line urgent read of rank 0, waits for the REF, and B, an
// urgent read of 256 beats of 16 bytes over one page of rank 1, enters after
// A and passes N at a line end.
task automatic pass_round(bit [29:0] normal_page, bit [29:0] burst_page, bit [29:0] urgent_page,
                          output pass_round_t round);
  bit [29:0] line;

  pass_wait_refresh(round.refresh);
  u_mon.log_cmds.delete();
  u_mon.log_on = 1'b1;

  // N on R
  round.normal = qos_read(normal_page, 64, PassNormalId, QosNormal);
  master[PassPort].submit(round.normal);
  while (round.normal.rcycle.size() == 0) @(posedge clk);
  wait_cycles(rng.below(3));

  // A held by the refresh
  line         = urgent_page + 30'(rng.below(64));
  round.urgent = qos_read(line, 1, PassUrgentId, QosUrgent);
  master[PassPort].submit(round.urgent);
  while (round.urgent.t_addr < 0) @(posedge clk);
  wait_cycles(rng.range(1, 4));

  // B long and urgent
  round.burst     = burst_txn(1'b0, {burst_page, 6'h0}, 256, 4, BurstIncr);
  round.burst.id  = PassBurstId;
  round.burst.qos = QosUrgent;
  master[PassPort].submit(round.burst);

  wait_txn(round.normal);
  wait_txn(round.urgent);
  wait_txn(round.burst);
  u_mon.log_on    = 1'b0;
  round.urgent_rd = pass_read_cycle(line);
  u_mon.log_cmds.delete();
endtask

// B took R from N before the RD of A, entered after A, and still had two of
// its lines to send once the line of A was in. Only the REF of the round
// counts in the bound of A.
function automatic bit pass_setup(pass_round_t round);
  tb_axi_txn normal;
  tb_axi_txn burst;
  longint    line_in;
  normal  = round.normal;
  burst   = round.burst;
  line_in = round.urgent_rd + PassReturnCycles;
  if (round.urgent_rd < 0 || burst.rcycle.size() == 0 || normal.rcycle.size() == 0) return 1'b0;
  if (burst.t_entry <= round.urgent.t_entry) return 1'b0;
  if (burst.rcycle[0] <= normal.rcycle[0] || burst.rcycle[0] >= normal.t_done) return 1'b0;
  if (burst.rcycle[0] >= round.urgent_rd) return 1'b0;
  if (beats_after(burst, line_in) < 2 * burst.line_beats()) return 1'b0;
  return round.urgent.ref_running + model.ref_count[0] - round.urgent.ref_marks[0] == 1;
endfunction

function automatic void pass_trace(pass_round_t round, bit held);
  tb_axi_txn urgent;
  longint    origin;
  longint    latency;
  string     times;
  string     setup;
  setup = held ? "held" : "missed";
  urgent = round.urgent;
  origin = urgent.t_entry;
  latency = pass_latency(urgent);
  times = $sformatf(
      "REF %0d, N R %0d-%0d, B entry %0d, B R %0d-%0d, RD of A %0d, A R %0d-%0d",
      round.refresh - origin,
      round.normal.rcycle[0] - origin,
      round.normal.t_done - origin,
      round.burst.t_entry - origin,
      round.burst.rcycle[0] - origin,
      round.burst.t_done - origin,
      round.urgent_rd - origin,
      urgent.rcycle[0] - origin,
      urgent.t_done - origin
  );
  tb_log::info($sformatf(
               "A %0d cycles from entry, bound %0d, B_U %0d, B_R %0d, setup %s. From the entry of A: %s",
               latency,
               urgent.bound,
               urgent.beats_urgent,
               urgent.beats_r_line,
               setup,
               times
               ));
endfunction

// =============================================================================
// urgent_pass_parked
// =============================================================================

task automatic test_urgent_pass_parked();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  bit           [29:0] pages       [$];
  pass_round_t         round;
  int                  rounds;
  int                  normal_bank;
  int                  burst_bank;
  int                  held;
  int                  over;
  longint              worst;
  longint              worst_bound;
  longint              latency;
  bit                  setup;

  max_cycles    = 200_000;
  cfg           = ddr4_3200();
  cfg.two_ranks = 1;
  start(cfg, qos_settings());
  if (!model.urgent_checked) tb_log::error("the urgent bound is not checked with these settings");
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;

  // Two pages each for N and B in two banks of rank 1, and two for A in rank 0
  normal_bank = rng.below(4);
  burst_bank  = (normal_bank + rng.range(1, 3)) % 4;
  pages.push_back(pass_page(1, normal_bank));
  pages.push_back(next_row_page(pages[0]));
  pages.push_back(pass_page(1, burst_bank));
  pages.push_back(next_row_page(pages[2]));
  pages.push_back(pass_page(0, rng.below(4)));
  pages.push_back(pass_page(0, rng.below(4)));
  fill_pages(pages);
  wait_quiet();
  foreach (master[p]) master[p].set_pace(0, 100);

  held        = 0;
  over        = 0;
  worst       = -1;
  worst_bound = 0;
  for (int k = 0; k < rounds; k++) begin
    pass_round(pages[k%2], pages[2+k%2], pages[4+k%2], round);
    setup = pass_setup(round);
    if (setup) held++;
    pass_trace(round, setup);

    // B entered after A, so neither B_U nor B_R of A may hold its beats
    if (round.urgent.beats_urgent != 0 || round.urgent.beats_r_line > round.normal.line_beats())
      tb_log::error($sformatf(
                    "bound of A counts B: B_U %0d, B_R %0d",
                    round.urgent.beats_urgent,
                    round.urgent.beats_r_line
                    ));

    latency = pass_latency(round.urgent);
    if (latency > round.urgent.bound) over++;
    if (latency > worst) begin
      worst       = latency;
      worst_bound = round.urgent.bound;
    end
  end

  $display(
      "MEASURE urgent_pass_parked urgent read A: max %0d cycles from entry (bound %0d there), %0d of %0d over their bound",
      worst, worst_bound, over, rounds);
  $display(
      "MEASURE urgent_pass_parked setup: B on R ahead of N before the RD of A, two B lines left once A was in, in %0d of %0d rounds",
      held, rounds);
  if (held == 0)
    tb_log::error(
        "urgent_pass_parked: setup never reached, B never took R from N before the line of A was in with two of its lines left");
endtask
