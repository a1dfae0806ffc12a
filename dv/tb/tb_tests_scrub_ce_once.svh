// =============================================================================
// tb_tests_scrub_ce_once.svh : scrubbed words counted once under traffic
// =============================================================================

localparam int ScrubOnceLines = 16;

bit scrub_once_on;
int scrub_once_injected;

// Traffic pages outside the banks of the scrub page, so every RD to that
// bank and column on the DFI belongs to a scrub range line
task automatic scrub_once_pages(int count, int scrub_ba, ref bit [29:0] pages[$]);
  bit [29:0] page;
  tb_daddr_t where;
  bit        seen;
  while (pages.size() < count) begin
    page  = random_page();
    where = map.decode(page);
    if (where.ba == scrub_ba) continue;
    seen = 1'b0;
    foreach (pages[i]) if (pages[i] == page) seen = 1'b1;
    if (!seen) pages.push_back(page);
  end
endtask

// CA parity errors on random RD and WR commands, one recovery at a time
task automatic scrub_once_alerts();
  longint sample;
  while (scrub_once_on) begin
    wait_cycles(rng.range(150, 450));
    if (!scrub_once_on) break;
    u_phy.corrupt_parity_next(rng.chance(50) ? CmdRd : CmdWr, rng.below(4));
    scrub_once_injected++;
    wait_alert(scrub_once_injected, 20000, sample);
    if (sample < 0) break;
  end
endtask

function automatic bit scrub_once_hit(tb_cmd_t cmd, bit [29:0] line);
  tb_daddr_t where;
  where = map.decode(line);
  return cmd.rank == where.rank && cmd.bg == where.bg && cmd.ba == where.ba &&
      cmd.col == 8 * where.col;
endfunction

// Scrub reads of the next line that reached the DFI between the first RD of
// a line and the last RD of it before its writeback
function automatic int scrub_once_overtakes(bit [29:0] first, longint from);
  longint first_rd [ScrubOnceLines];
  longint last_rd  [ScrubOnceLines];
  longint written  [ScrubOnceLines];
  tb_cmd_t cmd;
  int      count;
  foreach (first_rd[k]) begin
    first_rd[k] = -1;
    last_rd[k]  = -1;
    written[k]  = -1;
  end
  foreach (u_mon.log_cmds[i]) begin
    if (u_mon.log_cmds[i].cycle < from) continue;
    cmd = u_mon.log_cmds[i].cmd;
    for (int k = 0; k < ScrubOnceLines; k++) begin
      if (!scrub_once_hit(cmd, first + 30'(k)) || written[k] >= 0) continue;
      if (cmd.kind == CmdRd || cmd.kind == CmdRda) begin
        if (first_rd[k] < 0) first_rd[k] = u_mon.log_cmds[i].cycle;
        last_rd[k] = u_mon.log_cmds[i].cycle;
      end else if (cmd.kind == CmdWr || cmd.kind == CmdWra) begin
        written[k] = u_mon.log_cmds[i].cycle;
      end
    end
  end
  count = 0;
  for (int k = 0; k + 1 < ScrubOnceLines; k++)
    if (first_rd[k + 1] > first_rd[k] && first_rd[k + 1] < last_rd[k]) count++;
  return count;
endfunction

task automatic test_scrub_ce_once(bit alerts);
  /*verilator no_inline_task*/
  tb_ctrl_t            settings;
  bit           [29:0] pages      [$];
  bit           [29:0] scrub_page [$];
  bit           [29:0] first;
  bit           [29:0] line;
  bit           [ 7:0] syndrome   [ScrubOnceLines];
  bit           [31:0] ce_before;
  bit           [31:0] ce_after;
  bit           [31:0] value;
  bit           [31:0] info;
  bit           [31:0] where;
  tb_ecc_word_t        stored;
  tb_daddr_t           scrub_bank;
  tb_axi_txn           txn;
  int                  bit_index;
  int                  word;
  int                  interval;
  int                  demand;
  int                  erroneous;
  int                  expected;
  int                  waited;
  int                  overtakes;
  int                  logged;
  longint              scrub_from;

  max_cycles = 400_000;
  settings   = ctrl_defaults();
  alert_start(ddr4_3200(), settings);
  interval = alerts ? 250 : 40;
  void'($value$plusargs("SCRUB_INTERVAL=%d", interval));

  pick_pages(1, scrub_page);
  scrub_bank = map.decode(scrub_page[0]);
  scrub_once_pages(4, scrub_bank.ba, pages);
  pages.push_back(next_row_page(pages[0]));
  pages.push_back(next_row_page(pages[1]));
  fill_pages(pages);
  fill_pages(scrub_page);
  foreach (pages[i]) traffic.add_page(pages[i]);
  wait_quiet(100, 20000);

  // One single-bit error in every line of the range
  first = scrub_page[0] + 30'(16 * rng.below(4));
  for (int k = 0; k < ScrubOnceLines; k++) begin
    line      = first + 30'(k);
    word      = rng.below(8);
    bit_index = rng.below(72);
    wait_in_dram(line);
    backdoor_flip(line, word, bit_index);
    syndrome[k] = bit_syndrome(bit_index);
    stored      = tb_ecc::decode_word(backdoor_read(line) [word]);
    if (!stored.ce) tb_log::error($sformatf("injected error in %s is not correctable",
                                            map.text(line)));
  end
  clear_ecc_status();
  reg_read(RegEccCeCnt, ce_before);

  // Demand reads of a few lines count their word every time
  demand = 0;
  for (int k = 0; k < 6; k++) begin
    txn = line_txn(1'b0, first + 30'(rng.below(ScrubOnceLines)), '0, '1, 8'h1);
    run_txn(0, txn);
    demand++;
  end
  reg_read(RegEccCeCnt, ce_after);
  $display("MEASURE %0d demand reads of scrub range lines: ECC_CE_CNT +%0d", demand,
           ce_after - ce_before);
  if (ce_after - ce_before != 32'(demand))
    tb_log::error($sformatf("ECC_CE_CNT moved by %0d for %0d demand reads of one bad word each",
                            ce_after - ce_before, demand));
  reg_read(RegEccLogInfo, info);
  if (!info[31] || info[9] || info[8])
    tb_log::error($sformatf("ECC_LOG_INFO %h after demand reads, expected valid, not scrub", info));
  reg_write(RegEccLogInfo, 32'h8000_0000);

  // Words still wrong when the scrubber comes
  erroneous = 0;
  for (int k = 0; k < ScrubOnceLines; k++) begin
    line = first + 30'(k);
    if (576'(backdoor_read(line)) != tb_ecc::encode_line(model.newest(line).data, 1'b0))
      erroneous++;
  end
  expected = int'(ce_after - ce_before) + erroneous;

  // Scrub passes under traffic on every port
  random_pace(0, 100);
  foreach (master[p]) master[p].aw_late = 0;
  alert_traffic_on = 1'b1;
  fork
    alert_random_traffic(4'b1111, 8);
  join_none
  wait_cycles(200);
  scrub_from    = longint'(tb_log::cycle);
  scrub_once_on       = 1'b1;
  scrub_once_injected = 0;
  if (alerts) begin
    fork
      scrub_once_alerts();
    join_none
  end
  set_scrub(first, first + 30'(ScrubOnceLines - 1), interval, 1'b1);
  for (int k = 0; k < ScrubOnceLines; k++)
    wait_in_dram(first + 30'(k), ScrubOnceLines * interval + 20000);
  scrub_once_on = 1'b0;
  wait_cycles(2 * interval);

  // A parity error still waiting for its command is taken by the traffic
  waited = 0;
  while (alert_falls.size() < scrub_once_injected && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  set_scrub(first, first + 30'(ScrubOnceLines - 1), interval, 1'b0);
  alert_stop_traffic();
  wait_cycles(600);

  // Counters and log
  reg_read(RegEccCeCnt, ce_after);
  reg_read(RegEccUeCnt, value);
  reg_read(RegEccLogInfo, info);
  reg_read(RegEccLogAddr, where);
  overtakes = scrub_once_overtakes(first, scrub_from);
  $display("MEASURE %0d bad words scrubbed, %0d demand reads, %0d alerts injected: ECC_CE_CNT +%0d, expected +%0d",
           erroneous, demand, scrub_once_injected, ce_after - ce_before, expected);
  $display("MEASURE %0d scrub reads of the next line ahead of the last RD before a writeback",
           overtakes);
  if (ce_after - ce_before != 32'(expected))
    tb_log::error($sformatf("ECC_CE_CNT moved by %0d, expected %0d (%0d demand, %0d scrubbed)",
                            ce_after - ce_before, expected, demand, erroneous));
  if (value != 0) tb_log::error($sformatf("ECC_UE_CNT reads %0d, expected 0", value));

  logged = -1;
  for (int k = 0; k < ScrubOnceLines; k++)
    if (where[29:0] == map.log_address(first + 30'(k))) logged = k;
  if (!info[31] || !info[9] || info[8])
    tb_log::error($sformatf("ECC_LOG_INFO %h, expected valid, scrub, not ue", info));
  else if (logged < 0)
    tb_log::error($sformatf("ECC_LOG_ADDR %h is no line of the scrub range", where));
  else if (info[7:0] != syndrome[logged])
    tb_log::error($sformatf("ECC_LOG_INFO syndrome %h, expected %h for %s", info[7:0],
                            syndrome[logged], map.text(first + 30'(logged))));

  if (alerts) begin
    if (scrub_once_injected == 0)
      tb_log::error("no CA parity error was injected during the scrub pass");
    if (u_phy.parity_error_count() != scrub_once_injected)
      tb_log::error($sformatf("devices saw %0d parity errors, %0d were injected",
                              u_phy.parity_error_count(), scrub_once_injected));
    reg_expect(RegAlertCnt, 32'(scrub_once_injected), "ALERT_CNT at the end");
  end else if (overtakes == 0) begin
    tb_log::error("no scrub read of the next line came ahead of an old-data read");
  end
endtask
