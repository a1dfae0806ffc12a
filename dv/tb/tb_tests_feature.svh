// =============================================================================
// tb_tests_feature.svh : regulator, update, interrupt, low-power and QoS tests
// =============================================================================

localparam int AckNormal  = 0;
localparam int AckDelayed = 1;
localparam int AckNever   = 2;
localparam int AckLinger  = 3;
localparam int AckMixed   = 4;

localparam bit [31:0] MrsGo = 32'h8000_0000;

// =============================================================================
// PHY side of the update and low-power handshakes
// =============================================================================

// The tests answer dfi_ctrlupd_req and dfi_lp_ctrl_req themselves by forcing
// the acknowledge, because the PHY model holds its update acknowledge for as
// long as the request stays high.

bit     update_on;
int     update_mode;
bit     update_ack;
bit     update_req_last;
longint update_rise;
int     update_delay;
int     update_hold;
longint update_ack_rise;
longint update_ack_fall;
longint update_rises      [$];
int     update_lengths    [$];
int     update_release    [$];
int     update_acked;
int     update_unacked;
int     update_bad_cycles;

bit     lowpower_on;
int     lowpower_mode;
bit     lowpower_ack;
bit     lowpower_req_last;
logic   [3:0][1:0] lowpower_cke_last;
longint lowpower_rise;
longint lowpower_fall;
int     lowpower_delay;
int     lowpower_linger;
bit     lowpower_acked;
int     lowpower_requests [3];
int     lowpower_acks;
int     lowpower_unacked;
int     lowpower_lingered;
int     lowpower_wakeups  [$];
int     lowpower_bad_cycles;

function automatic bit dfi_quiet();
  return dfi_cs_n == '1 && dfi_wrdata_en == '0 && dfi_rddata_en == '0 && dfi_rddata_valid == '0;
endfunction

function automatic void drive_update_ack(bit value);
  update_ack = value;
  ctrlupd_ack_held  = 1'b1;
  ctrlupd_ack_value = value;
endfunction

function automatic void drive_lowpower_ack(bit value);
  lowpower_ack = value;
  lp_ctrl_ack_held  = 1'b1;
  lp_ctrl_ack_value = value;
endfunction

function automatic int plan_mode(int mode);
  return (mode == AckMixed) ? int'(rng.below(4)) : mode;
endfunction

// Controller update: cycle c is sampled, the acknowledge is set for c + 1
function automatic void update_step();
  longint now;
  int     mode;
  bit     req;
  now = longint'(tb_log::cycle);
  req = dfi_ctrlupd_req;

  if ((req || update_ack) && !dfi_quiet()) begin
    update_bad_cycles++;
    if (update_bad_cycles <= 5)
      tb_log::error($sformatf("DFI command or data while the controller update is open"));
  end

  // Request rises
  if (req && !update_req_last) begin
    update_rises.push_back(now);
    update_rise     = now;
    update_ack_rise = -1;
    update_ack_fall = -1;
    mode            = plan_mode(update_mode);
    update_delay    = (mode == AckNever) ? -1 : rng.range(1, 8);
    update_hold     = (mode == AckDelayed) ? rng.range(20, 60) : rng.range(1, 12);
  end

  // Request falls
  if (!req && update_req_last) begin
    update_lengths.push_back(int'(now - update_rise));
    if (update_ack_rise < 0) begin
      update_unacked++;
      if (now - update_rise != 16)
        tb_log::error($sformatf(
                      "unacknowledged controller update held %0d cycles, expected 16",
                      now - update_rise
                      ));
    end else if (update_ack) begin
      tb_log::error("dfi_ctrlupd_req fell while dfi_ctrlupd_ack was high");
    end else begin
      update_acked++;
      update_release.push_back(int'(now - update_ack_fall));
      if (now - update_ack_fall > 2)
        tb_log::error($sformatf(
                      "dfi_ctrlupd_req fell %0d cycles after dfi_ctrlupd_ack", now - update_ack_fall
                      ));
    end
  end

  // Acknowledge for the next cycle
  if (!req) begin
    drive_update_ack(1'b0);
  end else if (update_delay >= 0) begin
    if (!update_ack && update_ack_rise < 0 && now + 1 - update_rise >= update_delay) begin
      drive_update_ack(1'b1);
      update_ack_rise = now + 1;
    end else if (update_ack && now + 1 - update_ack_rise >= update_hold) begin
      drive_update_ack(1'b0);
      update_ack_fall = now + 1;
    end
  end
  update_req_last = req;
endfunction

// 0 active, 1 power-down, 2 self-refresh, taken over the configured ranks
function automatic int rank_power_state();
  int state;
  state = 2;
  for (int r = 0; r < 1 + dram_cfg.two_ranks; r++) begin
    if (dfi_cke[3][r]) return 0;
    if (!u_phy.model.chan.in_sr[r]) state = 1;
  end
  return state;
endfunction

// Commands of the cycle by phase, for messages
function automatic string dfi_phase_text();
  string text;
  tb_cmd_t cmd;
  text = "";
  for (int p = 0; p < 4; p++) begin
    cmd = u_mon.decode(p);
    if (cmd.kind != CmdDes) text = {text, $sformatf("%s rank %0d phase %0d ", cmd_name(cmd.kind), cmd.rank, p)};
  end
  return (text == "") ? "CKE change" : text;
endfunction

// CKE of any phase differs from the last phase of the cycle before
function automatic bit cke_moved();
  for (int p = 0; p < 4; p++) if (dfi_cke[p] != lowpower_cke_last[3]) return 1'b1;
  return 1'b0;
endfunction

// DFI low power: cycle c is sampled, the acknowledge is set for c + 1
function automatic void lowpower_step();
  longint now;
  int     mode;
  bit     req;
  bit     ack;
  now = longint'(tb_log::cycle);
  req = dfi_lp_ctrl_req;
  ack = dfi_lp_ctrl_ack;

  if ((req || ack) && (dfi_cs_n != '1 || cke_moved())) begin
    lowpower_bad_cycles++;
    if (lowpower_bad_cycles <= 5)
      tb_log::error($sformatf(
                    "%s during the low-power handshake (request %b, acknowledge %b, request rose in cycle %0d, CKE %b after %b)",
                    dfi_phase_text(),
                    req,
                    ack,
                    (req && !lowpower_req_last) ? now : lowpower_rise,
                    dfi_cke,
                    lowpower_cke_last[3]
                    ));
  end
  if (now == lowpower_rise + 1) lowpower_requests[rank_power_state()]++;

  // Request rises
  if (req && !lowpower_req_last) begin
    if (ack) tb_log::error("dfi_lp_ctrl_req rose before the last acknowledge fell");
    lowpower_wakeups.push_back(int'(dfi_lp_ctrl_wakeup));
    lowpower_rise   = now;
    lowpower_fall   = -1;
    lowpower_acked  = 1'b0;
    mode            = plan_mode(lowpower_mode);
    lowpower_delay  = (mode == AckNever) ? -1 : (mode == AckDelayed) ? rng.range(20, 40) :
        rng.range(1, 4);
    lowpower_linger = (mode == AckLinger) ? rng.range(10, 30) : rng.range(0, 2);
  end
  if (!req && lowpower_req_last) begin
    lowpower_fall = now;
    if (!lowpower_acked) lowpower_unacked++;
  end

  // Acknowledge for the next cycle
  if (req && !lowpower_ack && !lowpower_acked && lowpower_delay >= 0 &&
      now + 1 - lowpower_rise >= lowpower_delay) begin
    drive_lowpower_ack(1'b1);
    lowpower_acked = 1'b1;
    lowpower_acks++;
  end else if (!req && lowpower_ack && now + 1 - lowpower_fall >= lowpower_linger) begin
    if (lowpower_linger >= 10) lowpower_lingered++;
    drive_lowpower_ack(1'b0);
  end

  lowpower_req_last = req;
  lowpower_cke_last = dfi_cke;
endfunction

always @(negedge clk) begin
  if (rst_n && update_on) update_step();
  if (rst_n && lowpower_on) lowpower_step();
end

task automatic update_begin(int mode);
  update_rises.delete();
  update_lengths.delete();
  update_release.delete();
  update_acked      = 0;
  update_unacked    = 0;
  update_bad_cycles = 0;
  update_req_last   = dfi_ctrlupd_req;
  update_mode       = mode;
  u_phy.set_ctrlupd_forced(1'b1);
  drive_update_ack(1'b0);
  update_on = 1'b1;
endtask

task automatic lowpower_begin(int mode);
  foreach (lowpower_requests[k]) lowpower_requests[k] = 0;
  lowpower_wakeups.delete();
  lowpower_acks       = 0;
  lowpower_unacked    = 0;
  lowpower_lingered   = 0;
  lowpower_bad_cycles = 0;
  lowpower_req_last   = dfi_lp_ctrl_req;
  lowpower_cke_last   = dfi_cke;
  lowpower_mode       = mode;
  lowpower_rise       = -2;
  drive_lowpower_ack(1'b0);
  lowpower_on = 1'b1;
endtask

// =============================================================================
// Common steps
// =============================================================================

task automatic reg_write_strobed(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe);
  tb_apb_op op;
  op       = new();
  op.write = 1'b1;
  op.addr  = addr;
  op.wdata = data;
  op.strb  = strobe;
  reg_access(op, 1'b0);
endtask

function automatic void dfi_event_counts(output longint seen[5]);
  seen[0] = u_mon.counts[CmdRd] + u_mon.counts[CmdRda];
  seen[1] = u_mon.counts[CmdWr] + u_mon.counts[CmdWra];
  seen[2] = u_mon.counts[CmdAct];
  seen[3] = u_mon.counts[CmdPre] + u_mon.counts[CmdPrea] + u_mon.counts[CmdRda] +
      u_mon.counts[CmdWra];
  seen[4] = u_mon.counts[CmdRef];
endfunction

// Each counter with the DFI counts just before and just after its read
task automatic read_events(output bit [31:0] count[8], output longint low[5],
                           output longint high[5]);
  longint seen_before[5];
  longint seen_after [5];
  for (int k = 0; k < 8; k++) begin
    dfi_event_counts(seen_before);
    read_event(tb_evt_e'(k), count[k]);
    dfi_event_counts(seen_after);
    if (k < 5) begin
      low[k]  = seen_before[k];
      high[k] = seen_after[k];
    end
  end
endtask

task automatic wait_status_clear(bit [31:0] mask, int limit, output bit cleared);
  bit [31:0] status;
  int        waited;
  waited = 0;
  reg_read(RegStatus, status);
  while ((status & mask) != 0 && waited < limit) begin
    wait_cycles(4);
    waited += 7;
    reg_read(RegStatus, status);
  end
  cleared = (status & mask) == 0;
endtask

// =============================================================================
// regulators
// =============================================================================

localparam int RegulatorWindowSlack = 33;

typedef struct {
  int rate;
  int burst;
  bit enable;
} tb_regulator_t;

// One region of 512 lines per port, all in bank p of row 1, so four
// saturating streams meet no row conflict under the open policy
function automatic bit [29:0] regulator_line(int port, int index);
  return line_at(0, 0, port, 1, 0) + 30'(index % 512);
endfunction

task automatic program_regulators(tb_regulator_t setting[NumPorts]);
  bit [31:0] value;
  for (int p = 0; p < NumPorts; p++) begin
    value = {15'h0, setting[p].enable, 8'(setting[p].burst), 8'(setting[p].rate)};
    reg_write(12'(RegRegul0 + 4 * p), value);
    reg_expect(12'(RegRegul0 + 4 * p), value, "REGUL read back");
    model.regul_rate[p] = setting[p].enable ? setting[p].rate : 0;
  end
endtask

// Keeps 32 one-line reads open on every port in the mask for the given
// cycles and counts the lines each port completes inside the window
task automatic regulator_run(bit [NumPorts-1:0] ports, int warmup, int window,
                             output int lines[NumPorts], output real occupancy);
  tb_axi_txn txn;
  tb_axi_txn sent     [NumPorts][$];
  int        next     [NumPorts];
  longint    first;
  longint    last;
  longint    data_start;

  foreach (next[p]) next[p] = rng.below(512);
  data_start = u_mon.data_cycles;
  first      = longint'(tb_log::cycle) + warmup;
  last  = first + window;
  while (longint'(tb_log::cycle) < last) begin
    if (longint'(tb_log::cycle) == first) data_start = u_mon.data_cycles;
    for (int p = 0; p < NumPorts; p++) begin
      if (ports[p] && master[p].outstanding() < 32) begin
        txn = line_txn(1'b0, regulator_line(p, next[p]), '0, '1, 8'(p));
        master[p].submit(txn);
        sent[p].push_back(txn);
        next[p]++;
      end
    end
    @(posedge clk);
  end
  occupancy = 100.0 * real'(u_mon.data_cycles - data_start) / real'(window);
  wait_idle();

  foreach (lines[p]) begin
    lines[p] = 0;
    foreach (sent[p][i]) if (sent[p][i].t_done >= first && sent[p][i].t_done < last) lines[p]++;
  end
endtask

task automatic test_regulators();
  /*verilator no_inline_task*/
  tb_ctrl_t      settings;
  tb_regulator_t setting   [NumPorts];
  int            lines     [NumPorts];
  int            window;
  int            expected;
  int            slack;
  real           occupancy;

  settings              = ctrl_defaults();
  settings.page_policy0 = 0;
  start(ddr4_3200(), settings);
  for (int p = 0; p < NumPorts; p++) for (int k = 0; k < 512; k++) preset_line(regulator_line(p, k));
  foreach (master[p]) master[p].set_pace(0, 100);
  if (!$value$plusargs("WINDOW=%d", window)) window = 20000;

  // Rates adding up to 62.5% of the bus, so no port waits on another
  setting[0] = '{16, 8, 1'b1};
  setting[1] = '{32, 16, 1'b1};
  setting[2] = '{48, 4, 1'b1};
  setting[3] = '{64, 32, 1'b1};
  program_regulators(setting);
  regulator_run(4'b1111, 2000, window, lines, occupancy);
  $display("MEASURE regulators: data-bus occupancy %0.1f%% over %0d cycles", occupancy, window);

  for (int p = 0; p < NumPorts; p++) begin
    expected = setting[p].rate * window / 256;
    slack    = setting[p].burst + RegulatorWindowSlack;
    $display(
        "MEASURE regulator port %0d: rate %0d burst %0d, %0d lines in %0d cycles, share %0.2f%% against %0.2f%% (limit %0d +- %0d lines)",
        p, setting[p].rate, setting[p].burst, lines[p], window,
        100.0 * real'(lines[p]) / real'(window), 100.0 * real'(setting[p].rate) / 256.0, expected,
        slack);
    if (lines[p] > expected + slack || lines[p] < expected - slack)
      tb_log::error($sformatf(
                    "port %0d completed %0d lines, the regulator allows %0d +- %0d",
                    p,
                    lines[p],
                    expected,
                    slack
                    ));
  end

  // Burst: buckets filled by an idle spell, then every port starts at once
  setting[0] = '{8, 4, 1'b1};
  setting[1] = '{8, 12, 1'b1};
  setting[2] = '{8, 24, 1'b1};
  setting[3] = '{8, 48, 1'b1};
  program_regulators(setting);
  wait_cycles(48 * 256 / 8 + 500);
  regulator_run(4'b1111, 0, 600, lines, occupancy);
  for (int p = 0; p < NumPorts; p++) begin
    expected = setting[p].burst + setting[p].rate * 600 / 256;
    $display(
        "MEASURE regulator burst port %0d: rate %0d burst %0d, %0d lines in the first 600 cycles (allowed %0d to %0d)",
        p, setting[p].rate, setting[p].burst, lines[p], setting[p].burst, expected + 1);
    if (lines[p] < setting[p].burst || lines[p] > expected + 1)
      tb_log::error($sformatf(
                    "port %0d completed %0d lines after an idle spell, burst %0d allows %0d to %0d",
                    p,
                    lines[p],
                    setting[p].burst,
                    setting[p].burst,
                    expected + 1
                    ));
  end

  // A disabled regulator no longer limits its port
  setting[0] = '{26, 8, 1'b0};
  setting[1] = '{26, 8, 1'b1};
  setting[2] = '{26, 8, 1'b1};
  setting[3] = '{26, 8, 1'b1};
  program_regulators(setting);
  regulator_run(4'b1111, 1000, 5000, lines, occupancy);
  expected = 26 * 5000 / 256 + 8 + RegulatorWindowSlack;
  $display("MEASURE regulator disabled on port 0: %0d lines in 5000 cycles, the others %0d %0d %0d",
           lines[0], lines[1], lines[2], lines[3]);
  if (lines[0] <= expected)
    tb_log::error($sformatf(
                  "port 0 with its regulator disabled completed only %0d lines (rate limit %0d)",
                  lines[0],
                  expected
                  ));
endtask

// =============================================================================
// runtime_mrs
// =============================================================================

typedef struct {
  int        mr;
  bit [17:0] value;
  bit [1:0]  ranks;
} tb_mrs_t;

// Mode registers the device should hold, per rank
logic [17:0] mrs_expected[2][7];
bit          mrs_traffic_done;

task automatic run_mrs(tb_mrs_t mrs, bit try_busy, ref int busy_seen);
  bit     [31:0] status;
  bit     [17:0] driven;
  bit     [ 1:0] targets;
  bit            cleared;
  int            first;
  int            found;

  reg_write(RegIntStatus, 32'h20);
  first = u_mon.log_cmds.size();
  reg_write(RegMrsCmd, MrsGo | {6'h0, mrs.ranks, 1'b0, 3'(mrs.mr), 2'h0, mrs.value});

  // A second go while the first is busy is refused as a whole
  reg_read(RegStatus, status);
  if (status[4]) begin
    busy_seen++;
    if (try_busy) reg_write(RegMrsCmd, MrsGo | {6'h0, 2'b11, 1'b0, 3'd3, 2'h0, 18'h4}, 1'b1);
  end

  wait_status_clear(32'h10, 8000, cleared);
  if (!cleared) tb_log::error($sformatf("STATUS.mrs_busy still set after MRS to MR%0d", mrs.mr));
  reg_read(RegIntStatus, status);
  if (!status[5]) tb_log::error($sformatf("INT_STATUS %h without mrs_done", status));
  wait_cycles(4);

  targets = mrs.ranks & (dram_cfg.two_ranks ? 2'b11 : 2'b01);
  driven  = {mrs.value[17], 3'b000, mrs.value[13:0]};
  found   = 0;
  for (int i = first; i < u_mon.log_cmds.size(); i++) begin
    tb_cmd_t cmd;
    cmd = u_mon.log_cmds[i].cmd;
    if (cmd.kind != CmdMrs) continue;
    found++;
    if (!targets[cmd.rank])
      tb_log::error($sformatf("MRS to rank %0d, ranks %b were selected", cmd.rank, mrs.ranks));
    if (cmd.mr != mrs.mr || 18'(cmd.row) != driven)
      tb_log::error($sformatf(
                    "MRS MR%0d A %05h on the DFI, expected MR%0d A %05h",
                    cmd.mr,
                    18'(cmd.row),
                    mrs.mr,
                    driven
                    ));
    targets[cmd.rank] = 1'b0;
    mrs_expected[cmd.rank][mrs.mr] = driven;
  end
  if (targets != 0) tb_log::error($sformatf("no MRS for ranks %b", targets));
  $display("RESULT MRS MR%0d value %05h ranks %b: %0d commands on the DFI", mrs.mr, mrs.value,
           mrs.ranks, found);
endtask

// Every command to the rank of a run-time MRS comes at least tMOD after it
function automatic int check_mrs_spacing();
  int count;
  count = 0;
  foreach (u_mon.log_cmds[i]) begin
    tb_cmd_t mrs;
    mrs = u_mon.log_cmds[i].cmd;
    if (mrs.kind != CmdMrs) continue;
    count++;
    for (int j = i + 1; j < u_mon.log_cmds.size(); j++) begin
      tb_cmd_t next;
      next = u_mon.log_cmds[j].cmd;
      if (next.rank != mrs.rank) continue;
      if (next.kind != CmdMrs && next.t < mrs.t + dram_cfg.mod)
        tb_log::error($sformatf("%s %0d nCK after the MRS to rank %0d, tMOD %0d",
                                cmd_name(next.kind), next.t - mrs.t, mrs.rank, dram_cfg.mod));
      break;
    end
  end
  return count;
endfunction

task automatic test_runtime_mrs();
  /*verilator no_inline_task*/
  tb_dram_cfg_t          cfg;
  tb_ctrl_t              settings;
  tb_mr_set_t            initial_mr;
  bit           [29:0]   pages      [$];
  tb_mrs_t               mrs_list   [$];
  int                    busy_seen;
  int                    commands;

  cfg           = ddr4_3200();
  cfg.two_ranks = 1;
  settings      = ctrl_defaults();
  set_config(cfg, settings);
  reset_dut();
  wait_cycles(2);
  reg_write(RegMrsCmd, MrsGo | 32'h0160_1019, 1'b1);
  program_and_init(cfg, settings);

  initial_mr = mr_values(cfg);
  for (int r = 0; r < 2; r++) for (int k = 0; k < 7; k++) mrs_expected[r][k] = initial_mr[k];
  pick_rank_pages(3, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  wait_quiet(100);
  u_mon.log_cmds.delete();
  u_mon.log_on = 1'b1;

  // VrefDQ, RTT_NOM, RTT_WR and RTT_PARK changes keep every field that LAT
  // and FEAT mirror. The MR5 value also sets A16:A14, which must not reach
  // the DFI.
  mrs_list.push_back('{6, {initial_mr[6][17:6], 6'd30}, 2'b01});
  mrs_list.push_back('{1, initial_mr[1] | 18'h00100, 2'b10});
  mrs_list.push_back('{2, (initial_mr[2] & ~18'h00E00) | 18'h00400, 2'b11});
  mrs_list.push_back('{5, initial_mr[5] | 18'h1C0C0, 2'b11});
  mrs_list.push_back('{6, {initial_mr[6][17:6], 6'd20}, 2'b00});
  mrs_list.push_back('{6, {initial_mr[6][17:6], 6'd22}, 2'b11});
  mrs_list.push_back('{4, initial_mr[4], 2'b10});

  random_pace(10, 80);
  mrs_traffic_done = 1'b0;
  fork
    begin
      run_random_for(4'b1111, 12000, 6);
      mrs_traffic_done = 1'b1;
    end
  join_none

  busy_seen = 0;
  wait_cycles(500);
  foreach (mrs_list[i]) begin
    run_mrs(mrs_list[i], mrs_list[i].ranks == 2'b11, busy_seen);
    wait_cycles(rng.range(200, 1200));
  end
  while (!mrs_traffic_done) @(posedge clk);
  wait_quiet(100);

  commands = check_mrs_spacing();
  for (int r = 0; r < 2; r++) begin
    for (int k = 0; k < 7; k++) begin
      if (u_phy.rank[r].mr[k] !== mrs_expected[r][k])
        tb_log::error($sformatf(
                      "rank %0d holds MR%0d %05h, expected %05h",
                      r,
                      k,
                      u_phy.rank[r].mr[k],
                      mrs_expected[r][k]
                      ));
    end
  end
  $display("MEASURE run-time MRS: %0d MRS commands for %0d writes of MRS_CMD, busy seen %0d times",
           commands, mrs_list.size(), busy_seen);
  if (busy_seen == 0) tb_log::error("STATUS.mrs_busy never read high after a go");
endtask

// =============================================================================
// ctrlupd
// =============================================================================

task automatic test_ctrlupd();
  /*verilator no_inline_task*/
  bit       [29:0] pages   [$];
  int              interval;
  int              quiet_bound;
  int              first;
  int              gap;
  int              gap_min;
  int              gap_max;
  int              length_max;
  int              release_max;
  int              late;
  int              expected;
  longint          phase_start;

  start(ddr4_3200(), ctrl_defaults());
  pick_pages(4, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  wait_quiet(100);
  if (!$value$plusargs("INTERVAL=%d", interval)) interval = 1500;
  quiet_bound = model.rfc_cycles + 64;

  update_begin(AckMixed);
  phase_start = longint'(tb_log::cycle);
  reg_write(RegCtrlupd, {1'b1, 7'h0, 24'(interval)});
  reg_expect(RegCtrlupd, {1'b1, 7'h0, 24'(interval)}, "CTRLUPD read back");

  // Idle, then under traffic with PHY updates as well
  wait_cycles(6 * interval + 200);
  random_pace(10, 80);
  u_phy.enable_phyupd(500, 1500);
  run_random_for(4'b1111, 10 * interval, 8);
  u_phy.disable_phyupd();
  wait_quiet(100);

  // No request once disabled
  reg_write(RegCtrlupd, {1'b0, 7'h0, 24'(interval)});
  wait_cycles(40);
  while (dfi_ctrlupd_req) @(posedge clk);
  first = update_rises.size();
  wait_cycles(3 * interval);
  if (update_rises.size() != first)
    tb_log::error($sformatf("%0d controller updates after CTRLUPD.enable was cleared",
                            update_rises.size() - first));

  // Interval between requests, with room for the quiet time and the update
  gap_min = 1 << 30;
  gap_max = 0;
  late    = 0;
  for (int i = 1; i < first; i++) begin
    gap = int'(update_rises[i] - update_rises[i-1]);
    if (gap < gap_min) gap_min = gap;
    if (gap > gap_max) gap_max = gap;
    if (gap < interval - quiet_bound || gap > interval + quiet_bound + update_lengths[i-1]) begin
      late++;
      tb_log::error($sformatf(
                    "controller updates %0d cycles apart, CTRLUPD.interval %0d", gap, interval));
    end
  end
  expected    = int'((longint'(tb_log::cycle) - phase_start - 3 * interval) /
                     (interval + quiet_bound + 60)) - 1;
  length_max  = 0;
  release_max = 0;
  foreach (update_lengths[i]) if (update_lengths[i] > length_max) length_max = update_lengths[i];
  foreach (update_release[i]) if (update_release[i] > release_max) release_max = update_release[i];
  $display(
      "MEASURE controller updates %0d (%0d acknowledged, %0d not), gaps %0d to %0d cycles (interval %0d), longest request %0d cycles, request low %0d cycles after the acknowledge fell",
      first, update_acked, update_unacked, gap_min, gap_max, interval, length_max, release_max);
  $display("MEASURE DFI commands or data enables during an open update: %0d cycles",
           update_bad_cycles);
  if (first < expected)
    tb_log::error($sformatf("%0d controller updates, at least %0d expected", first, expected));
  if (update_acked == 0 || update_unacked == 0)
    tb_log::error("both acknowledged and unacknowledged updates must be seen");
  update_on = 1'b0;
  ctrlupd_ack_held = 1'b0;
  u_phy.set_ctrlupd_forced(1'b0);
endtask

// =============================================================================
// irq_counters
// =============================================================================

// Interrupt line against status and enable for one source, then its clear
task automatic irq_probe(int source);
  bit [31:0] status;
  bit [ 5:0] enables[3];
  bit        expected;

  reg_read(RegIntStatus, status);
  if (!status[source]) begin
    tb_log::error($sformatf("INT_STATUS %h, bit %0d not set", status, source));
    return;
  end
  enables[0] = 6'h00;
  enables[1] = 6'(1 << source);
  enables[2] = 6'h3F & ~6'(1 << source);
  foreach (enables[i]) begin
    reg_write(RegIntEnable, {26'h0, enables[i]});
    wait_cycles(2);
    expected = (status[5:0] & enables[i]) != 0;
    if (irq !== expected)
      tb_log::error($sformatf(
                    "irq_o %b with INT_STATUS %h and INT_ENABLE %h", irq, status, enables[i]));
  end

  // A W1C bit acts only with its byte strobe
  reg_write(RegIntEnable, {26'h0, enables[1]});
  reg_write_strobed(RegIntStatus, 32'(1 << source), 4'b1110);
  reg_read(RegIntStatus, status);
  if (!status[source]) tb_log::error("INT_STATUS bit cleared by a write without its strobe");
  reg_write(RegIntStatus, 32'(1 << source));
  wait_cycles(2);
  reg_read(RegIntStatus, status);
  if (status[source]) tb_log::error($sformatf("INT_STATUS bit %0d not cleared by W1C", source));
  if (irq) tb_log::error($sformatf("irq_o high after INT_STATUS bit %0d was cleared", source));
  reg_write(RegIntEnable, 32'h0);
endtask

// Urgent reads of the alert traffic, held by the model to their bound with
// one recovery term per alert sample near them
task automatic urgent_across_recovery(tb_axi_txn reads[$]);
  int     counted[2];
  int     over   [2];
  longint worst  [2];
  longint bound  [2];
  longint margin [2];
  longint latency;
  bit     crossed;

  foreach (counted[k]) begin
    counted[k] = 0;
    over[k]    = 0;
    worst[k]   = 0;
    bound[k]   = 0;
    margin[k]  = 1 << 30;
  end
  foreach (reads[i]) begin
    if (!reads[i].urgent || !reads[i].done || reads[i].lines() != 1) continue;
    if (reads[i].bound < 0) begin
      tb_log::error($sformatf("no urgent bound applied to %s", reads[i].text()));
      continue;
    end
    crossed = (model.alert_term(reads[i], 1'b0) != 0);
    latency = reads[i].t_done - reads[i].t_entry;
    counted[crossed]++;
    if (latency > worst[crossed]) begin
      worst[crossed] = latency;
      bound[crossed] = reads[i].bound;
    end
    if (reads[i].bound - latency < margin[crossed]) margin[crossed] = reads[i].bound - latency;
    if (latency > reads[i].bound) over[crossed]++;
  end

  $display("MEASURE urgent reads across a recovery, entry to last R: max %0d cycles (bound %0d there) over %0d reads, least margin %0d, %0d over their bound",
           worst[1], bound[1], counted[1], margin[1], over[1]);
  $display("MEASURE urgent reads of the alert traffic outside recoveries: max %0d cycles (bound %0d there) over %0d reads, least margin %0d, %0d over their bound",
           worst[0], bound[0], counted[0], margin[0], over[0]);
  if (counted[1] == 0) tb_log::error("no urgent read overlapped a recovery");
endtask

task automatic test_irq_counters();
  /*verilator no_inline_task*/
  tb_dram_cfg_t         cfg;
  tb_ctrl_t             settings;
  tb_mrs_t              mrs;
  bit            [29:0] lines        [$];
  bit            [29:0] quiet_lines  [$];
  bit            [29:0] line;
  bit            [31:0] value;
  bit            [31:0] evt_start    [8];
  bit            [31:0] evt_end      [8];
  bit            [31:0] count_start;
  bit            [31:0] count_end;
  bit            [ 7:0] bad_words;
  bit           [511:0] data;
  longint               low_start    [5];
  longint               high_start   [5];
  longint               low_end      [5];
  longint               high_end     [5];
  longint               sample;
  tb_axi_txn            txn;
  tb_version            version;
  int                   busy_seen;
  int                   read_lines;
  int                   urgent_lines;
  int                   partial_lines;
  int                   words;
  int                   first_bit;
  int                   second_bit;
  int                   alerts;
  int                   delta;
  string                names        [8];

  names                   = '{"RD CAS", "WR CAS", "ACT", "PRE", "REF", "forward", "RMW read",
                              "urgent CAS"};
  cfg                     = ddr4_3200();
  settings                = ctrl_defaults();
  settings.urgent_port_en = 1;
  settings.urgent_port    = 2;
  settings.qos_en         = 1;
  max_cycles              = 400_000;
  alert_start(cfg, settings, 3);

  // init_done is the one source set at the start
  reg_expect(RegIntStatus, 32'h10, "INT_STATUS after init");
  if (irq) tb_log::error("irq_o high with INT_ENABLE clear");
  irq_probe(4);

  // mrs_done, set at once for an empty rank mask
  busy_seen = 0;
  mrs       = '{6, 18'h01019, 2'b00};
  run_mrs(mrs, 1'b0, busy_seen);
  irq_probe(5);

  // Line pools: 512 lines that traffic writes, 256 that only port 2 reads
  for (int k = 0; k < 512; k++) begin
    line = line_at(0, k % 4, (k / 4) % 4, 3 + k / 128, (k / 16) % 8);
    preset_line(line);
    lines.push_back(line);
  end
  for (int k = 0; k < 256; k++) begin
    line = line_at(0, k % 4, (k / 4) % 4, 40, 8 + k / 16);
    preset_line(line);
    quiet_lines.push_back(line);
  end
  wait_quiet(100);
  read_events(evt_start, low_start, high_start);

  // Isolated partial writes, one RMW read each
  partial_lines = 24;
  for (int k = 0; k < partial_lines; k++) begin
    txn = line_txn(1'b1, lines[k * 7], rng.bits512(), partial_strobes(), 8'h1);
    run_txn(k % 2, txn);
    wait_in_dram(lines[k * 7]);
  end
  read_events(evt_end, low_end, high_end);
  delta = int'(evt_end[EvtRmwRead] - evt_start[EvtRmwRead]);
  $display("MEASURE EVT6 rose by %0d for %0d isolated partial writes", delta, partial_lines);
  if (delta != partial_lines)
    tb_log::error($sformatf("EVT6 rose by %0d for %0d partial writes", delta, partial_lines));

  // Full writes and reads on four ports, urgent by port and by QoS
  read_events(evt_start, low_start, high_start);
  read_lines   = 0;
  urgent_lines = 0;
  random_pace(8, 80);
  for (int cycle = 0; cycle < 12000; cycle++) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (master[p].outstanding() >= 6 || rng.chance(60)) continue;
      if (p == 2) begin
        txn = line_txn(1'b0, quiet_lines[rng.below(256)], '0, '1, 8'(rng.below(4)));
        urgent_lines++;
        read_lines++;
      end else if (rng.chance(35)) begin
        line = lines[4 * rng.below(128) + p];
        txn  = line_txn(1'b1, line, rng.bits512(), '1, 8'h0);
      end else begin
        txn = line_txn(1'b0, lines[rng.below(512)], '0, '1, 8'(rng.below(4)));
        read_lines++;
      end
      txn.qos = 4'(rng.below(16));
      master[p].submit(txn);
    end
    @(posedge clk);
  end
  wait_idle();
  wait_quiet(100);
  read_events(evt_end, low_end, high_end);

  for (int k = 0; k < 8; k++) begin
    $display("MEASURE EVT%0d %-10s rose by %0d", k, names[k], evt_end[k] - evt_start[k]);
    if (k < 5 &&
        (longint'(evt_end[k] - evt_start[k]) < low_end[k] - high_start[k] ||
         longint'(evt_end[k] - evt_start[k]) > high_end[k] - low_start[k]))
      tb_log::error($sformatf(
                    "EVT%0d (%s) rose by %0d, the DFI carried %0d to %0d",
                    k,
                    names[k],
                    evt_end[k] - evt_start[k],
                    low_end[k] - high_start[k],
                    high_end[k] - low_start[k]
                    ));
  end
  delta = int'((evt_end[EvtForward] - evt_start[EvtForward]) +
               (evt_end[EvtRdCas] - evt_start[EvtRdCas]) -
               (evt_end[EvtRmwRead] - evt_start[EvtRmwRead]));
  $display("MEASURE %0d read lines on AXI, forwards plus demand RD CAS %0d, %0d urgent port lines",
           read_lines, delta, urgent_lines);
  if (delta != read_lines)
    tb_log::error($sformatf(
                  "forwards and demand reads add up to %0d for %0d read lines", delta, read_lines));
  if (evt_end[EvtForward] == evt_start[EvtForward]) tb_log::error("no forward counted");
  if (evt_end[EvtRmwRead] != evt_start[EvtRmwRead])
    tb_log::error("EVT6 rose without a partial write");
  if (int'(evt_end[EvtUrgent] - evt_start[EvtUrgent]) != urgent_lines)
    tb_log::error($sformatf(
                  "EVT7 rose by %0d for %0d reads of the urgent port",
                  evt_end[EvtUrgent] - evt_start[EvtUrgent],
                  urgent_lines
                  ));

  // Correctable errors: one to three bad words per line, one read each
  foreach (master[p]) master[p].set_pace(0, 100);
  reg_write(RegEccLogInfo, 32'h8000_0000);
  reg_read(RegEccCeCnt, count_start);
  words = 0;
  for (int k = 0; k < 6; k++) begin
    line      = quiet_lines[16 * k + 3];
    bad_words = '0;
    for (int w = 0; w <= k % 3; w++) begin
      int word;
      do word = rng.below(8); while (bad_words[word]);
      bad_words[word] = 1'b1;
      backdoor_flip(line, word, rng.below(72));
      words++;
    end
    run_txn(1 + k % 3, line_txn(1'b0, line));
  end
  wait_cycles(8);
  reg_read(RegEccCeCnt, count_end);
  $display("MEASURE ECC_CE_CNT rose by %0d for %0d corrected words", count_end - count_start, words);
  if (count_end - count_start != 32'(words))
    tb_log::error($sformatf("ECC_CE_CNT rose by %0d for %0d corrected words", count_end - count_start,
                            words));
  reg_read(RegEccLogAddr, value);
  if (value[29:0] != map.log_address(quiet_lines[3]))
    tb_log::error($sformatf("ECC_LOG_ADDR %h does not hold the first error", value));
  irq_probe(0);

  // Uncorrectable errors: two flips in one word of three lines
  reg_write(RegEccLogInfo, 32'h8000_0000);
  reg_read(RegEccUeCnt, count_start);
  for (int k = 0; k < 3; k++) begin
    int word;
    line       = quiet_lines[16 * k + 130];
    word       = rng.below(8);
    first_bit  = rng.below(64);
    second_bit = (first_bit + 1 + rng.below(63)) % 64;
    backdoor_flip(line, word, first_bit);
    backdoor_flip(line, word, second_bit);
    version = model.newest(line);
    data    = version.data;
    data[64*word+first_bit]  = ~data[64*word+first_bit];
    data[64*word+second_bit] = ~data[64*word+second_bit];
    model.preset(line, data, 8'(1 << word));
    run_txn(k, line_txn(1'b0, line));
  end
  wait_cycles(8);
  reg_read(RegEccUeCnt, count_end);
  $display("MEASURE ECC_UE_CNT rose by %0d for 3 uncorrectable words", count_end - count_start);
  if (count_end - count_start != 32'd3)
    tb_log::error($sformatf("ECC_UE_CNT rose by %0d for 3 uncorrectable words", count_end - count_start));
  reg_read(RegEccLogInfo, value);
  if (!value[31] || !value[8]) tb_log::error($sformatf("ECC_LOG_INFO %h after a UE", value));
  irq_probe(1);

  // Alerts: two parity errors, each recovered. Port 2 stays urgent, so the
  // model holds its reads to the urgent bound with the recovery term.
  if (!model.urgent_checked) tb_log::error("the urgent bound is not checked with these settings");
  alert_reads.delete();
  alert_traffic_on = 1'b1;
  fork
    alert_line_traffic(lines, 30, 6);
  join_none
  reg_read(RegAlertCnt, count_start);
  alerts = alert_falls.size();
  for (int k = 0; k < 2; k++) begin
    wait_cycles(rng.range(300, 900));
    u_phy.corrupt_parity_next(CmdRd, rng.below(3));
    wait_alert(alerts + k + 1, 20000, sample);
    wait_alert_count(int'(count_start) + k + 1);
  end
  alert_stop_traffic();
  reg_read(RegAlertCnt, count_end);
  $display("MEASURE ALERT_CNT rose by %0d for %0d falls of ALERT_n", count_end - count_start,
           alert_falls.size() - alerts);
  if (count_end - count_start != 32'(alert_falls.size() - alerts))
    tb_log::error($sformatf("ALERT_CNT rose by %0d for %0d alerts", count_end - count_start,
                            alert_falls.size() - alerts));
  irq_probe(2);
  urgent_across_recovery(alert_reads);

  // Fatal: every recovery fails on its first command
  reg_write(RegIntEnable, 32'h8);
  alert_traffic_on = 1'b1;
  fork
    alert_line_traffic(lines, 30, 6);
  join_none
  alerts = alert_falls.size();
  wait_cycles(rng.range(300, 900));
  u_phy.corrupt_parity_next(CmdRd, 0);
  wait_alert(alerts + 1, 20000, sample);
  for (int attempt = 1; attempt <= 3 && sample >= 0; attempt++) begin
    corrupt_after_mrs();
    wait_alert(alerts + attempt + 1, 4000, sample);
  end
  value = '0;
  for (int waited = 0; waited < 2000 && !value[3]; waited += 8) begin
    reg_read(RegStatus, value);
    wait_cycles(8);
  end
  if (!value[3]) tb_log::error("STATUS.fatal not set after the recoveries failed");
  reg_read(RegIntStatus, value);
  if (!value[3]) tb_log::error($sformatf("INT_STATUS %h without fatal", value));
  if (!irq) tb_log::error("irq_o low with INT_STATUS.fatal set and enabled");
  irq_probe(3);
  alert_traffic_on = 1'b0;
  wait_cycles(2);
  foreach (master[p]) master[p].drop_all();
endtask

// =============================================================================
// dfi_lp
// =============================================================================

task automatic lowpower_rounds(int rounds, int mode_first, ref int slept, input int slack = 0);
  int waited;
  for (int round = 0; round < rounds; round++) begin
    lowpower_mode = (mode_first == AckMixed) ? AckMixed : (mode_first + round) % 4;
    random_pace(10, 80);
    run_random_for(4'b1111, rng.range(200, 500), 6);
    wait_sleep(2'b11, 8 * model.rfc_cycles + 1500 + slack, waited);
    if (waited >= 0) slept++;
    else tb_log::error($sformatf("round %0d: the ranks never reported sleep", round));
    wait_cycles(rng.range(200, 700));
  end
endtask

function automatic longint last_cas_cycle(int rank);
  longint last;
  last = -1;
  for (int group = 0; group < 4; group++)
    if (u_mon.cas_last_t[rank][group] / 4 > last) last = u_mon.cas_last_t[rank][group] / 4;
  return last;
endfunction

// A rank can enter self-refresh again once the last burst is done, so every
// rank is sent a read and must then have left self-refresh with SRX.
task automatic wake_check(bit [29:0] pages[$]);
  tb_axi_txn        reads  [2];
  bit               asleep [2];
  int               behind;
  int               waited;
  string            state;
  tb_daddr_t        where;
  bit        [29:0] line;

  for (int r = 0; r < 2; r++) begin
    asleep[r] = u_phy.model.chan.in_sr[r];
    behind    = watch_times[r][CmdSre].size() - watch_times[r][CmdSrx].size();
    state     = asleep[r] ? "in self-refresh" : "awake";
    if (asleep[r] && behind > 0)
      state = $sformatf("in self-refresh since cycle %0d, last CAS %0d cycles before",
                        watch_times[r][CmdSre][$],
                        watch_times[r][CmdSre][$] - last_cas_cycle(r));
    $display("MEASURE rank %0d after traffic: %0d SRE, %0d SRX, %s", r,
             watch_times[r][CmdSre].size(), watch_times[r][CmdSrx].size(), state);
    if (behind != int'(asleep[r]))
      tb_log::error($sformatf(
                    "rank %0d: %0d SRE but %0d SRX after traffic, device %s",
                    r,
                    watch_times[r][CmdSre].size(),
                    watch_times[r][CmdSrx].size(),
                    state
                    ));
  end

  // Wake-up reads
  foreach (reads[r]) begin
    reads[r] = null;
    foreach (pages[i]) begin
      where = map.decode(pages[i]);
      if (reads[r] == null && where.rank == r) begin
        line     = pages[i] + 30'(rng.below(64));
        reads[r] = line_txn(1'b0, line, '0, '1, 8'(r));
        master[r].submit(reads[r]);
      end
    end
    if (reads[r] == null) tb_log::error($sformatf("no page on rank %0d for the wake-up read", r));
  end
  waited = 0;
  while (waited < 20000 && !((reads[0] == null || reads[0].done) &&
                             (reads[1] == null || reads[1].done))) begin
    @(posedge clk);
    waited++;
  end

  for (int r = 0; r < 2; r++) begin
    if (reads[r] != null && !reads[r].done)
      tb_log::error($sformatf("rank %0d: wake-up read not done after %0d cycles", r, waited));
    if (watch_times[r][CmdSrx].size() != watch_times[r][CmdSre].size())
      tb_log::error($sformatf(
                    "rank %0d: %0d SRE but %0d SRX after the wake-up read",
                    r,
                    watch_times[r][CmdSre].size(),
                    watch_times[r][CmdSrx].size()
                    ));
  end
  $display("MEASURE wake-up reads done after %0d cycles", waited);
endtask

task automatic test_dfi_lp();
  /*verilator no_inline_task*/
  tb_dram_cfg_t        cfg;
  bit           [29:0] pages [$];
  int                  slept;
  int                  before_sr;
  int                  sr_rounds;
  int                  wakeup_min;
  int                  wakeup_max;

  cfg = maint_cfg(1, 12480, 1'b1);
  start(cfg, ctrl_defaults());
  pick_rank_pages(2, pages);
  fill_pages(pages);
  foreach (pages[i]) traffic.add_page(pages[i]);
  traffic.write_pct = 50;
  watch_begin();
  lowpower_begin(AckNormal);
  slept = 0;

  // Power-down only
  set_power(32, 16'hFFFF, 1'b1, 1'b0);
  lowpower_rounds(4, AckMixed, slept);
  $display("MEASURE power-down: %0d PDE on rank 0, %0d low-power requests in power-down",
           watch_times[0][CmdPde].size(), lowpower_requests[1]);

  // Self-refresh, each acknowledge behaviour in turn. The ranks pulled in to
  // the limit while self-refresh was off and keep that credit through it, so
  // the REF that each SRE needs after an SRX can wait one interval for a tick.
  set_power(16'hFFFF, 200, 1'b0, 1'b1);
  before_sr = lowpower_requests[2];
  sr_rounds = 8;
  lowpower_rounds(sr_rounds, AckNormal, slept, int'(refresh_interval_nck() / 4));

  // Both, so that self-refresh can follow power-down
  set_power(32, 300, 1'b1, 1'b1);
  lowpower_rounds(4, AckMixed, slept);
  run_random_for(4'b1111, 300, 6);
  wait_quiet(100);

  wakeup_min = 16;
  wakeup_max = -1;
  foreach (lowpower_wakeups[i]) begin
    if (lowpower_wakeups[i] < wakeup_min) wakeup_min = lowpower_wakeups[i];
    if (lowpower_wakeups[i] > wakeup_max) wakeup_max = lowpower_wakeups[i];
  end
  for (int r = 0; r < 2; r++)
    $display("MEASURE rank %0d: %0d PDE, %0d PDX, %0d SRE, %0d SRX", r,
             watch_times[r][CmdPde].size(), watch_times[r][CmdPdx].size(),
             watch_times[r][CmdSre].size(), watch_times[r][CmdSrx].size());
  $display(
      "MEASURE low-power requests: %0d active, %0d power-down, %0d self-refresh; %0d acknowledged, %0d not, %0d with a lingering acknowledge, wake-up %0d to %0d",
      lowpower_requests[0], lowpower_requests[1], lowpower_requests[2], lowpower_acks,
      lowpower_unacked, lowpower_lingered, wakeup_min, wakeup_max);
  $display("MEASURE DFI commands or CKE changes during the low-power handshake: %0d cycles",
           lowpower_bad_cycles);

  if (lowpower_requests[2] - before_sr < sr_rounds)
    tb_log::error($sformatf("%0d low-power requests in %0d self-refresh gaps",
                            lowpower_requests[2] - before_sr, sr_rounds));
  if (lowpower_unacked == 0 || lowpower_lingered == 0)
    tb_log::error("an unacknowledged and a lingering acknowledge must both be seen");
  for (int r = 0; r < 2; r++)
    if (watch_times[r][CmdPde].size() == 0) tb_log::error($sformatf("rank %0d never powered down", r));
  wake_check(pages);
  if (watch_srx_in_lp != 0)
    tb_log::error($sformatf("%0d SRX while the DFI low-power request or acknowledge was high",
                            watch_srx_in_lp));
  check_refresh_totals();
  lowpower_on = 1'b0;
  lp_ctrl_ack_held = 1'b0;
endtask

// =============================================================================
// urgent_qos
// =============================================================================

task automatic test_urgent_qos();
  /*verilator no_inline_task*/
  tb_ctrl_t        settings;
  bit       [29:0] line;
  bit       [31:0] urgent_before;
  bit       [31:0] urgent_after;
  longint          capacity;
  longint          data_start;
  int              cycles;
  int              thresholds [2];
  tb_axi_txn       txn;

  settings        = ctrl_defaults();
  settings.qos_en = 1;
  start(ddr4_3200(), settings);
  capacity = longint'(map.capacity_lines());
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 15000;
  foreach (master[p]) master[p].set_pace(0, 100);
  read_event(EvtUrgent, urgent_before);

  // Reads over the whole rank, content placed by the backdoor as needed
  thresholds = '{11, 6};
  foreach (thresholds[t]) begin
    reg_write(RegQos, {23'h0, 1'b1, 4'(thresholds[t]), 4'h0});
    model.qos_thresh = thresholds[t];
    data_start       = u_mon.data_cycles;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      for (int p = 0; p < 3; p++) begin
        if (master[p].outstanding() < 32) begin
          line = 30'((rng.next() & 64'h7FFF_FFFF) % capacity);
          txn  = line_txn(1'b1, line, rng.bits512(), '1, 8'(p));
          txn.qos = 4'(rng.below(thresholds[t] + 1));
          master[p].submit(txn);
        end
      end
      if (master[3].outstanding() < 4) begin
        line = 30'((rng.next() & 64'h7FFF_FFFF) % capacity);
        if (!model.known(line) && !model.owners.exists(line)) preset_line(line);
        if (!model.owners.exists(line)) begin
          txn     = line_txn(1'b0, line, '0, '1, 8'(rng.below(4)));
          txn.qos = 4'(rng.range(thresholds[t] + 1, 15));
          master[3].submit(txn);
        end
      end
      @(posedge clk);
    end
    $display("MEASURE QoS threshold %0d: data-bus occupancy %0.1f%% over %0d cycles", thresholds[t],
             100.0 * real'(u_mon.data_cycles - data_start) / real'(cycles), cycles);
    wait_idle();
  end

  read_event(EvtUrgent, urgent_after);
  $display("MEASURE urgent reads by QoS, AR to last R: max %0d cycles over %0d reads, largest bound %0d, least margin %0d",
           model.max_urgent_latency, model.urgent_reads, model.max_urgent_bound,
           model.min_urgent_margin);
  if (model.urgent_reads < 100)
    tb_log::error($sformatf("only %0d urgent reads completed", model.urgent_reads));
  if (!model.urgent_checked) tb_log::error("urgent bound not checked in this configuration");
  if (urgent_after != urgent_before)
    tb_log::error($sformatf(
                  "EVT7 rose by %0d with QOS.urgent_port_en clear", urgent_after - urgent_before));
endtask
