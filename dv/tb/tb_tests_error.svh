// =============================================================================
// tb_tests_error.svh : ECC errors injected in the device
// =============================================================================

// Full line written through port 0 and settled in the device
task automatic ecc_prepare(bit [29:0] line);
  tb_axi_txn txn;
  txn = line_txn(1'b1, line, rng.bits512());
  run_txn(0, txn);
  wait_in_dram(line);
  wait_quiet(200);
endtask

function automatic bit [7:0] bit_syndrome(int bit_index);
  return (bit_index < 64) ? tb_ecc::column[bit_index] : 8'(1 << (bit_index - 64));
endfunction

task automatic check_log(bit [29:0] line, bit ue, bit [7:0] syndrome);
  bit [31:0] info;
  bit [31:0] where;
  reg_read(RegEccLogInfo, info);
  reg_read(RegEccLogAddr, where);
  if (!info[31] || info[8] != ue || info[7:0] != syndrome)
    tb_log::error($sformatf(
                  "ECC_LOG_INFO %h, expected valid, ue %0d, syndrome %h", info, ue, syndrome));
  if (where[29:0] != map.log_address(line))
    tb_log::error(
        $sformatf(
        "ECC_LOG_ADDR %h, expected %h for %s", where, map.log_address(line), map.text(line)));
endtask

task automatic clear_ecc_status();
  reg_write(RegEccLogInfo, 32'h8000_0000);
  reg_write(RegIntStatus, 32'h0000_003F);
endtask

// =============================================================================
// ecc_ce
// =============================================================================

task automatic test_ecc_ce();
  /*verilator no_inline_task*/
  bit           [29:0] pages     [$];
  bit           [29:0] line;
  bit           [31:0] ce_before;
  bit           [31:0] ce_after;
  bit           [31:0] ue_before;
  bit           [31:0] ue_after;
  bit           [31:0] status;
  int                  word;
  int                  bit_index;
  tb_ecc_word_t        stored;
  tb_axi_txn           txn;

  start(ddr4_3200(), ctrl_defaults());
  pick_pages(1, pages);
  foreach (master[p]) master[p].set_pace(0, 100);
  reg_write(RegIntEnable, 32'h1);

  for (int iter = 0; iter < 6; iter++) begin
    line = pages[0] + 30'(5 * iter);
    ecc_prepare(line);
    word      = rng.below(8);
    bit_index = (iter == 5) ? 64 + rng.below(8) : rng.below(72);
    backdoor_flip(line, word, bit_index);
    stored = tb_ecc::decode_word(backdoor_read(line) [word]);
    if (!stored.ce || stored.syndrome != bit_syndrome(bit_index))
      tb_log::error($sformatf(
                    "flipped bit %0d of word %0d does not decode as correctable", bit_index, word));

    clear_ecc_status();
    reg_read(RegEccCeCnt, ce_before);
    reg_read(RegEccUeCnt, ue_before);
    if (irq) tb_log::error("interrupt high with every status bit clear");

    txn = line_txn(1'b0, line);
    run_txn(1 + iter % 3, txn);
    wait_cycles(4);

    reg_read(RegEccCeCnt, ce_after);
    reg_read(RegEccUeCnt, ue_after);
    reg_read(RegIntStatus, status);
    if (ce_after != ce_before + 1)
      tb_log::error($sformatf(
                    "ECC_CE_CNT went from %0d to %0d after one corrected word", ce_before, ce_after
                    ));
    if (ue_after != ue_before) tb_log::error("ECC_UE_CNT moved on a correctable error");
    if (!status[0]) tb_log::error($sformatf("INT_STATUS %h without ce", status));
    if (!irq) tb_log::error("interrupt low with INT_STATUS.ce set and enabled");
    check_log(line, 1'b0, bit_syndrome(bit_index));
    $display("RESULT word %0d bit %0d corrected, syndrome %h", word, bit_index, bit_syndrome(
             bit_index));

    reg_write(RegIntStatus, 32'h1);
    wait_cycles(2);
    if (irq) tb_log::error("interrupt still high after INT_STATUS.ce was cleared");
  end
endtask

// =============================================================================
// ecc_ue
// =============================================================================

task automatic test_ecc_ue();
  /*verilator no_inline_task*/
  bit           [ 29:0] pages      [$];
  bit           [ 29:0] line;
  bit           [ 31:0] ue_before;
  bit           [ 31:0] ue_after;
  bit           [ 31:0] status;
  bit           [511:0] data;
  bit           [ 63:0] strb;
  int                   word;
  int                   first_bit;
  int                   second_bit;
  tb_version            version;
  tb_ecc_word_t         stored;
  tb_axi_txn            txn;

  start(ddr4_3200(), ctrl_defaults());
  pick_pages(1, pages);
  foreach (master[p]) master[p].set_pace(0, 100);
  reg_write(RegIntEnable, 32'h2);

  for (int iter = 0; iter < 4; iter++) begin
    line = pages[0] + 30'(7 * iter);
    ecc_prepare(line);

    // Two flips in one code word, the data as the device now holds it
    word       = rng.below(8);
    first_bit  = rng.below(72);
    second_bit = (first_bit + 1 + rng.below(71)) % 72;
    backdoor_flip(line, word, first_bit);
    backdoor_flip(line, word, second_bit);
    stored = tb_ecc::decode_word(backdoor_read(line) [word]);
    if (!stored.ue || stored.syndrome != (bit_syndrome(first_bit) ^ bit_syndrome(second_bit)))
      tb_log::error(
          $sformatf(
          "bits %0d and %0d of word %0d do not decode as uncorrectable", first_bit, second_bit, word
          ));
    version = model.newest(line);
    data    = version.data;
    if (first_bit < 64) data[64*word+first_bit] = ~data[64*word+first_bit];
    if (second_bit < 64) data[64*word+second_bit] = ~data[64*word+second_bit];
    model.preset(line, data, 8'(1 << word));

    clear_ecc_status();
    reg_read(RegEccUeCnt, ue_before);
    txn = line_txn(1'b0, line);
    run_txn(1, txn);
    wait_cycles(4);
    reg_read(RegEccUeCnt, ue_after);
    reg_read(RegIntStatus, status);
    if (ue_after != ue_before + 1)
      tb_log::error($sformatf(
                    "ECC_UE_CNT went from %0d to %0d after one bad word", ue_before, ue_after));
    if (!status[1]) tb_log::error($sformatf("INT_STATUS %h without ue", status));
    if (!irq) tb_log::error("interrupt low with INT_STATUS.ue set and enabled");
    check_log(line, 1'b1, bit_syndrome(first_bit) ^ bit_syndrome(second_bit));
    $display("RESULT word %0d bits %0d and %0d uncorrectable", word, first_bit, second_bit);

    // A partial write over the bad line poisons it
    strb = rng.next();
    if (strb == '1) strb[9] = 1'b0;
    txn = line_txn(1'b1, line, rng.bits512(), strb);
    run_txn(2, txn);
    txn = line_txn(1'b0, line);
    run_txn(3, txn);
    wait_in_dram(line);
    wait_quiet(200);
    txn = line_txn(1'b0, line);
    run_txn(1, txn);

    // A full write makes it good again
    txn = line_txn(1'b1, line, rng.bits512());
    run_txn(2, txn);
    txn = line_txn(1'b0, line);
    run_txn(3, txn);
    wait_in_dram(line);
  end
endtask

// =============================================================================
// tb_selfcheck
// =============================================================================

function automatic tb_axi_txn selfcheck_read(bit [7:0] id, int lines, bit urgent);
  tb_axi_txn txn;
  txn        = new();
  txn.id     = id;
  txn.addr   = 36'h1000;
  txn.len    = 2 * lines;
  txn.size   = 3'd5;
  txn.burst  = BurstIncr;
  txn.urgent = urgent;
  txn.build_segments();
  return txn;
endfunction

function automatic void selfcheck_beats(tb_axi_master port, tb_axi_txn txn, int beats);
  repeat (beats) begin
    port.check_r_order(txn);
    txn.rdata.push_back('0);
  end
  if (txn.rdata.size() == txn.len && port.r_holder == txn) port.r_holder = null;
endfunction

// Fed straight to the R order check of an idle port, with the read queue
// swapped for the three reads and the cover counts kept as they were. B
// passes N, A passes B, and the two must resume as B, then N.
function automatic void selfcheck_nested_pass(bit resume_in_order, output bit flagged);
  tb_axi_master port;
  tb_axi_txn    saved   [$];
  tb_axi_txn    normal;
  tb_axi_txn    burst;
  tb_axi_txn    urgent;
  int           counts  [string];
  int unsigned  errors_before;
  port          = master[0];
  saved         = port.read_queue;
  counts        = model.coverage;
  normal        = selfcheck_read(8'h5, 8, 1'b0);
  burst         = selfcheck_read(8'h2, 4, 1'b1);
  urgent        = selfcheck_read(8'h1, 1, 1'b1);
  port.read_queue = '{normal, burst, urgent};
  errors_before = tb_log::errors;

  selfcheck_beats(port, normal, 2);
  selfcheck_beats(port, burst, 2);
  selfcheck_beats(port, urgent, 2);
  if (resume_in_order) begin
    selfcheck_beats(port, burst, 6);
    selfcheck_beats(port, normal, 14);
  end else begin
    selfcheck_beats(port, normal, 14);
  end

  flagged         = (tb_log::errors != errors_before);
  tb_log::errors  = errors_before;
  port.read_queue = saved;
  port.r_holder   = null;
  port.r_paused.delete();
  model.coverage  = counts;
endfunction

// The scoreboard must flag a line whose content it does not expect, so a
// passing random test means something. Both planted faults are counted and
// then taken back from the error count.
task automatic test_tb_selfcheck();
  /*verilator no_inline_task*/
  bit [29:0] pages[$];
  bit [29:0] line;
  bit [511:0] data;
  int unsigned errors_before;
  tb_axi_txn txn;
  bit flagged;

  start(ddr4_3200(), ctrl_defaults());
  pick_pages(1, pages);
  foreach (master[p]) master[p].set_pace(0, 100);

  // Wrong data in the reference model
  line = pages[0];
  ecc_prepare(line);
  data = model.newest(line).data;
  data[100] = ~data[100];
  model.preset(line, data);
  errors_before = tb_log::errors;
  txn = line_txn(1'b0, line);
  run_txn(1, txn);
  if (tb_log::errors == errors_before) tb_log::error("scoreboard missed a data mismatch");
  else tb_log::errors = errors_before;
  model.forget(line);

  // Uncorrectable line in the device that the model does not know about
  line = pages[0] + 30'd9;
  ecc_prepare(line);
  backdoor_flip(line, 2, 5);
  backdoor_flip(line, 2, 40);
  errors_before = tb_log::errors;
  txn = line_txn(1'b0, line);
  run_txn(2, txn);
  if (tb_log::errors == errors_before) tb_log::error("scoreboard missed an unexpected SLVERR");
  else tb_log::errors = errors_before;

  // Latency bound
  model.age_read = -1100;
  errors_before = tb_log::errors;
  txn = line_txn(1'b0, pages[0] + 30'd20);
  model.preset(pages[0] + 30'd20, '0);
  txn.check_data = 1'b0;
  run_txn(3, txn);
  if (tb_log::errors == errors_before) tb_log::error("bound check missed a late read");
  else tb_log::errors = errors_before;
  model.age_read = ctrl.age_read;

  // R order of an urgent burst that passes a burst that passed another
  wait_idle();
  selfcheck_nested_pass(1'b1, flagged);
  if (flagged) tb_log::error("R order check flagged a nested pass that resumed in order");
  selfcheck_nested_pass(1'b0, flagged);
  if (!flagged) tb_log::error("R order check missed a paused burst that resumed out of order");
endtask
