// =============================================================================
// tb_tests_sched.svh : urgent preemption of a write drain
// =============================================================================

// =============================================================================
// jit_drain
// =============================================================================

typedef struct {
  longint act;
  longint rd;
  int     bg;
  int     writes_waiting;
  int     writes_late;
} tb_urgent_cmds_t;

// ACT and RD of an urgent read on the DFI, found by bank, row and column.
// The ACT is the last one to the bank before the RD, and act stays -1 when
// the row was already open at the AR handshake.
function automatic bit find_urgent_cmds(tb_axi_txn txn, output tb_urgent_cmds_t found);
  tb_daddr_t where;
  longint    act_at;
  int        open_row;
  tb_cmd_t   cmd;

  where    = map.decode(txn.addr[35:6]);
  act_at   = -1;
  open_row = -1;
  found    = '{act: -1, rd: -1, bg: where.bg, writes_waiting: 0, writes_late: 0};
  foreach (u_mon.log_cmds[i]) begin
    cmd = u_mon.log_cmds[i].cmd;
    if (cmd.rank != where.rank || cmd.bg != where.bg || cmd.ba != where.ba) continue;
    if (cmd.kind == CmdAct) begin
      act_at   = u_mon.log_cmds[i].cycle;
      open_row = cmd.row;
    end
    if (u_mon.log_cmds[i].cycle < txn.t_addr) continue;
    if ((cmd.kind == CmdRd || cmd.kind == CmdRda) && open_row == where.row &&
        cmd.col == 8 * where.col) begin
      found.rd  = u_mon.log_cmds[i].cycle;
      found.act = (act_at >= txn.t_addr) ? act_at : -1;
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Commands of one kind pair on the DFI from cycle from up to and without
// cycle upto, in one bank group when bg is given
function automatic int dfi_count(tb_cmd_e kind, tb_cmd_e other, longint from, longint upto,
                                 int bg = -1);
  int count;
  count = 0;
  foreach (u_mon.log_cmds[i]) begin
    if (u_mon.log_cmds[i].cycle < from) continue;
    if (u_mon.log_cmds[i].cycle >= upto) break;
    if (u_mon.log_cmds[i].cmd.kind != kind && u_mon.log_cmds[i].cmd.kind != other) continue;
    if (bg >= 0 && u_mon.log_cmds[i].cmd.bg != bg) continue;
    count++;
  end
  return count;
endfunction

function automatic int dfi_writes(longint from, longint upto, int bg = -1);
  return dfi_count(CmdWr, CmdWra, from, upto, bg);
endfunction

// The urgent_bound write load with one urgent read outstanding at a time, or
// READS_OPEN of them. AGE.write is set to its largest value, so every write
// stays normal and no write slot opens. Each urgent read outside a refresh
// is then checked on the DFI against the preemption rule: no write command
// after the bundle of its ACT up to its RD, and a RD at most 10 cycles after
// the ACT (tRCD of 6 cycles and the 4-cycle turnaround term of the urgent
// budget), plus 2 cycles for every other RD in between. With one read
// outstanding, no other ACT goes to the rank while the read waits for its
// ACT. While the read waits for its ACT, the drain must go on. Write
// readiness is not visible on the DFI, so this part asks for writes in at
// least half of the waits of 6 cycles or more.
task automatic test_jit_drain();
  tb_dram_cfg_t           cfg;
  tb_ctrl_t               settings;
  bit                     open_page;
  bit              [29:0] line;
  tb_axi_txn              txn;
  tb_axi_txn              urgent          [$];
  longint                 refresh_at      [$];
  tb_urgent_cmds_t        found;
  int                     cycles;
  int                     reads_open;
  int                     act_limit;
  int                     stolen;
  int                     checked;
  int                     hits;
  int                     long_waits;
  int                     fed_waits;
  int                     late;
  int                     same_group_last;
  longint                 act_to_rd;
  longint                 worst_act_to_rd;
  longint                 worst;
  real                    loaded;
  longint                 data_start;

  open_page               = $test$plusargs("OPEN_PAGE");
  cfg                     = ddr4_3200();
  cfg.check_refresh       = 1;
  settings                = ctrl_defaults();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 3;
  settings.page_policy0   = open_page ? 0 : 1;
  settings.age_write      = 65535;
  start(cfg, settings);

  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 3 * cfg.refi / 4;
  if (!$value$plusargs("READS_OPEN=%d", reads_open)) reads_open = 1;
  foreach (master[p]) begin
    master[p].set_pace(0, 100);
    master[p].aw_late = 0;
  end

  // Warm up the write queue, then one urgent read at a time
  for (int cycle = 0; cycle < 500; cycle++) begin
    offer_writes(64);
    @(posedge clk);
  end
  u_mon.log_cmds.delete();
  u_mon.log_on = 1'b1;
  data_start   = u_mon.data_cycles;
  for (int cycle = 0; cycle < cycles; cycle++) begin
    offer_writes(64);
    if (master[3].outstanding() < reads_open && rng.chance(20)) begin
      line = random_line();
      if (!model.known(line) && !model.owners.exists(line)) place_line(line);
      txn = line_txn(1'b0, line, '0, '1, 8'(rng.below(4)));
      urgent.push_back(txn);
      master[3].submit(txn);
    end
    @(posedge clk);
  end
  loaded = 100.0 * real'(u_mon.data_cycles - data_start) / real'(cycles);
  wait_idle();
  u_mon.log_on = 1'b0;

  // Rule on the DFI
  foreach (u_mon.log_cmds[i])
    if (u_mon.log_cmds[i].cmd.kind == CmdRef) refresh_at.push_back(u_mon.log_cmds[i].cycle);
  checked         = 0;
  hits            = 0;
  long_waits      = 0;
  fed_waits       = 0;
  late            = 0;
  stolen          = 0;
  same_group_last = 0;
  worst_act_to_rd = 0;
  worst           = 0;
  foreach (urgent[i]) begin
    if (!urgent[i].done || during_refresh(urgent[i], refresh_at)) continue;
    if (!find_urgent_cmds(urgent[i], found)) begin
      tb_log::error($sformatf("no RD found for urgent read %s", urgent[i].text()));
      continue;
    end
    checked++;
    if (urgent[i].t_done - urgent[i].t_addr > worst) worst = urgent[i].t_done - urgent[i].t_addr;
    if (urgent[i].t_done - urgent[i].t_addr > 128)
      tb_log::error($sformatf(
                    "urgent read took %0d cycles from AR to last R, bound 128: %s",
                    urgent[i].t_done - urgent[i].t_addr,
                    urgent[i].text()
                    ));
    if (found.act < 0) begin
      hits++;
      continue;
    end

    found.writes_late = dfi_writes(found.act + 1, found.rd);
    if (found.writes_late > 0) begin
      late++;
      if (late <= 4)
        tb_log::error($sformatf(
                      "%0d write commands after the urgent ACT in cycle %0d, RD in cycle %0d: %s",
                      found.writes_late,
                      found.act,
                      found.rd,
                      urgent[i].text()
                      ));
    end
    act_to_rd = found.rd - found.act;
    act_limit = 10 + 2 * dfi_count(CmdRd, CmdRda, found.act + 1, found.rd);
    if (act_to_rd > worst_act_to_rd) worst_act_to_rd = act_to_rd;
    if (act_to_rd > act_limit)
      tb_log::error($sformatf(
                    "urgent RD %0d cycles after its ACT, limit %0d: %s",
                    act_to_rd,
                    act_limit,
                    urgent[i].text()
                    ));
    if (dfi_writes(found.act - 2, found.act + 1, found.bg) > 0) same_group_last++;

    // The read queue marks the rank a cycle after the entry
    if (reads_open == 1 && dfi_count(CmdAct, CmdAct, urgent[i].t_addr + 6, found.act) > 0) begin
      stolen++;
      if (stolen <= 4)
        tb_log::error(
            $sformatf(
            "another ACT went before the urgent ACT in cycle %0d: %s", found.act, urgent[i].text()
            ));
    end

    // The read enters the queue about 3 cycles after its AR
    if (found.act - urgent[i].t_addr >= 10) begin
      long_waits++;
      found.writes_waiting = dfi_writes(urgent[i].t_addr + 4, found.act);
      if (found.writes_waiting > 0) fed_waits++;
    end
  end

  $display(
      "MEASURE jit_drain urgent reads checked %0d (row hits %0d), %0d with writes after the ACT",
      checked, hits, late);
  $display("MEASURE jit_drain waits of 6 or more cycles for the ACT: %0d, %0d with writes",
           long_waits, fed_waits);
  $display("MEASURE jit_drain ACTs ahead of a waiting urgent ACT: %0d reads", stolen);
  $display("MEASURE jit_drain ACT to RD max %0d cycles, AR to last R max %0d cycles",
           worst_act_to_rd, worst);
  $display("MEASURE jit_drain writes to the urgent bank group in the 3 cycles up to the ACT: %0d",
           same_group_last);
  $display("MEASURE jit_drain data-bus occupancy %0.1f%% over %0d cycles", loaded, cycles);
  if (checked < 20) tb_log::error($sformatf("only %0d urgent reads checked", checked));
  if (long_waits < 5) tb_log::error($sformatf("only %0d long waits for an ACT", long_waits));
  else if (2 * fed_waits < long_waits)
    tb_log::error($sformatf(
                  "writes went on in only %0d of %0d waits for an urgent ACT", fed_waits, long_waits
                  ));
endtask

// =============================================================================
// urgent_paced
// =============================================================================

// The urgent port reads one line every 8 cycles, three at most outstanding,
// each from the next bank of the rank in turn, while three ports fill the
// rank with writes. Closed pages make every read a page miss. The model
// checks every B against the write bound, which holds only if aged writes
// still get their slots under the stream, and every urgent read outside a
// refresh against 128 cycles.
task automatic test_urgent_paced();
  tb_dram_cfg_t        cfg;
  tb_ctrl_t            settings;
  bit           [29:0] line;
  tb_axi_txn           txn;
  tb_axi_txn           urgent     [$];
  longint              refresh_at [$];
  int                  cycles;
  int                  bank;
  int                  counted;
  longint              latency;
  longint              worst;
  longint              data_start;
  real                 loaded;

  cfg                     = ddr4_3200();
  cfg.check_refresh       = 1;
  settings                = ctrl_defaults();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 3;
  settings.page_policy0   = 1;
  start(cfg, settings);

  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 3 * cfg.refi / 2;
  foreach (master[p]) begin
    master[p].set_pace(0, 100);
    master[p].aw_late = 0;
  end

  u_mon.log_cmds.delete();
  u_mon.log_on = 1'b1;
  data_start   = u_mon.data_cycles;
  bank         = 0;
  for (int cycle = 0; cycle < cycles; cycle++) begin
    offer_writes(64);
    if (cycle % 8 == 0 && master[3].outstanding() < 3) begin
      line       = random_line();
      line[1:0]  = 2'(bank % 4);
      line[10:9] = 2'(bank / 4);
      bank       = (bank + 1) % 16;
      if (!model.known(line) && !model.owners.exists(line)) place_line(line);
      txn = line_txn(1'b0, line, '0, '1, 8'(rng.below(4)));
      urgent.push_back(txn);
      master[3].submit(txn);
    end
    @(posedge clk);
  end
  loaded = 100.0 * real'(u_mon.data_cycles - data_start) / real'(cycles);
  wait_idle();
  u_mon.log_on = 1'b0;

  foreach (u_mon.log_cmds[i])
    if (u_mon.log_cmds[i].cmd.kind == CmdRef) refresh_at.push_back(u_mon.log_cmds[i].cycle);
  counted = 0;
  worst   = 0;
  foreach (urgent[i]) begin
    if (!urgent[i].done || during_refresh(urgent[i], refresh_at)) continue;
    latency = urgent[i].t_done - urgent[i].t_addr;
    counted++;
    if (latency > worst) worst = latency;
    if (latency > 128)
      tb_log::error(
          $sformatf(
          "urgent read took %0d cycles from AR to last R, bound 128: %s", latency, urgent[i].text()
          ));
  end
  $display("MEASURE urgent_paced urgent reads %0d outside a refresh, AR to last R max %0d cycles",
           counted, worst);
  $display("MEASURE urgent_paced data-bus occupancy %0.1f%% over %0d cycles", loaded, cycles);
  if (counted < 100) tb_log::error($sformatf("only %0d urgent reads counted", counted));
endtask

// =============================================================================
// urgent_forward
// =============================================================================

// Under the urgent_bound write load, port 0 writes a line and, once its B is
// back, the urgent port reads the line while the write is most likely still
// queued, so the read is served from the write queue. Such a read needs no
// DRAM command and must still meet 128 cycles from AR to last R. The model
// checks the data.
task automatic test_urgent_forward();
  tb_dram_cfg_t           cfg;
  tb_ctrl_t               settings;
  bit              [29:0] line;
  tb_axi_txn              write;
  tb_axi_txn              txn;
  tb_axi_txn              urgent    [$];
  longint                 refresh_at[$];
  tb_urgent_cmds_t        found;
  int                     cycles;
  int                     counted;
  int                     forwarded;
  longint                 latency;
  longint                 worst;

  cfg                     = ddr4_3200();
  cfg.check_refresh       = 1;
  settings                = ctrl_defaults();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 3;
  settings.page_policy0   = 1;
  start(cfg, settings);

  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 3 * cfg.refi / 4;
  foreach (master[p]) begin
    master[p].set_pace(0, 100);
    master[p].aw_late = 0;
  end

  u_mon.log_cmds.delete();
  u_mon.log_on = 1'b1;
  write        = null;
  for (int cycle = 0; cycle < cycles; cycle++) begin
    offer_writes(64);
    if (write == null && rng.chance(5)) begin
      line = random_line();
      if (!model.known(line) && !model.owners.exists(line)) place_line(line);
      write = line_txn(1'b1, line, rng.bits512(), '1, 8'h40);
      write.build_segments();
      if (model.write_blocked(write)) write = null;
      else master[0].submit(write);
    end
    if (write != null && write.done && master[3].outstanding() == 0) begin
      txn = line_txn(1'b0, write.addr[35:6], '0, '1, 8'(rng.below(4)));
      urgent.push_back(txn);
      master[3].submit(txn);
      write = null;
    end
    @(posedge clk);
  end
  wait_idle();
  u_mon.log_on = 1'b0;

  foreach (u_mon.log_cmds[i])
    if (u_mon.log_cmds[i].cmd.kind == CmdRef) refresh_at.push_back(u_mon.log_cmds[i].cycle);
  counted   = 0;
  forwarded = 0;
  worst     = 0;
  foreach (urgent[i]) begin
    if (!urgent[i].done || during_refresh(urgent[i], refresh_at)) continue;
    latency = urgent[i].t_done - urgent[i].t_addr;
    counted++;
    if (!find_urgent_cmds(urgent[i], found)) forwarded++;
    if (latency > worst) worst = latency;
    if (latency > 128)
      tb_log::error(
          $sformatf(
          "urgent read took %0d cycles from AR to last R, bound 128: %s", latency, urgent[i].text()
          ));
  end
  $display(
      "MEASURE urgent_forward urgent reads %0d outside a refresh, %0d with no RD, max %0d cycles",
      counted, forwarded, worst);
  if (counted < 20) tb_log::error($sformatf("only %0d urgent reads counted", counted));
  if (2 * forwarded < counted)
    tb_log::error(
        $sformatf(
        "only %0d of %0d urgent reads were served from the write queue", forwarded, counted));
endtask
