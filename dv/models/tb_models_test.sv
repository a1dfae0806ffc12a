// =============================================================================
// tb_models_test.sv : self-test of the PHY and DDR4 rank models
// =============================================================================

module tb_models_test;
  import tb_dram_pkg::*;

  // ===========================================================================
  // DFI signals
  // ===========================================================================

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  tb_dram_cfg_t          cfg;

  logic [3:0][17:0]      dfi_address = '0;
  logic [3:0][1:0]       dfi_bg = '0;
  logic [3:0][1:0]       dfi_ba = '0;
  logic [3:0]            dfi_act_n = '1;
  logic [3:0][1:0]       dfi_cs_n = '1;
  logic [3:0][1:0]       dfi_cke = '0;
  logic [3:0][1:0]       dfi_odt = '0;
  logic [3:0]            dfi_reset_n = '0;
  logic [3:0]            dfi_parity_in = '0;
  logic [3:0]            dfi_alert_n;
  logic [3:0]            dfi_wrdata_en = '0;
  logic [3:0][143:0]     dfi_wrdata = '0;
  logic [3:0][17:0]      dfi_wrdata_dbi_n = '1;
  logic [3:0]            dfi_rddata_en = '0;
  logic [3:0]            dfi_rddata_valid;
  logic [3:0][143:0]     dfi_rddata;
  logic [3:0][17:0]      dfi_rddata_dbi_n;
  logic                  dfi_init_start = 1'b0;
  logic                  dfi_init_complete;
  logic                  dfi_ctrlupd_req = 1'b0;
  logic                  dfi_ctrlupd_ack;
  logic                  dfi_phyupd_req;
  logic [1:0]            dfi_phyupd_type;
  logic                  dfi_phyupd_ack = 1'b0;
  logic                  dfi_lp_ctrl_req = 1'b0;
  logic                  dfi_lp_ctrl_ack;

  tb_dfi_phy #(
    .TrainCycles   (20),
    .PhyupdAckLimit(64)
  ) u_phy (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg               (cfg),
    .dfi_address       (dfi_address),
    .dfi_bg            (dfi_bg),
    .dfi_ba            (dfi_ba),
    .dfi_act_n         (dfi_act_n),
    .dfi_cs_n          (dfi_cs_n),
    .dfi_cke           (dfi_cke),
    .dfi_odt           (dfi_odt),
    .dfi_reset_n       (dfi_reset_n),
    .dfi_parity_in     (dfi_parity_in),
    .dfi_alert_n       (dfi_alert_n),
    .dfi_wrdata_en     (dfi_wrdata_en),
    .dfi_wrdata        (dfi_wrdata),
    .dfi_wrdata_dbi_n  (dfi_wrdata_dbi_n),
    .dfi_rddata_en     (dfi_rddata_en),
    .dfi_rddata_valid  (dfi_rddata_valid),
    .dfi_rddata        (dfi_rddata),
    .dfi_rddata_dbi_n  (dfi_rddata_dbi_n),
    .dfi_init_start    (dfi_init_start),
    .dfi_init_complete (dfi_init_complete),
    .dfi_ctrlupd_req   (dfi_ctrlupd_req),
    .dfi_ctrlupd_ack   (dfi_ctrlupd_ack),
    .dfi_phyupd_req    (dfi_phyupd_req),
    .dfi_phyupd_type   (dfi_phyupd_type),
    .dfi_phyupd_ack    (dfi_phyupd_ack),
    .dfi_lp_ctrl_req   (dfi_lp_ctrl_req),
    .dfi_lp_ctrl_wakeup(4'h0),
    .dfi_lp_ctrl_ack   (dfi_lp_ctrl_ack)
  );

  always #1 clk = ~clk;

  // ===========================================================================
  // Cycle driver
  // ===========================================================================

  typedef struct {
    bit          valid;
    logic [1:0]  cs_n;
    logic        act_n;
    logic [17:0] addr;
    logic [1:0]  bg;
    logic [1:0]  ba;
  } slot_t;

  typedef struct {
    longint   cycle;
    tb_line_t line;
    bit       dbi;
  } data_t;

  longint   now = 0;
  slot_t    slot[4];
  logic [1:0] cke_level = 2'b00;
  logic     reset_level = 1'b0;
  data_t    wr_queue[$];
  longint   rd_queue[$];
  longint   odt_until[2] = '{-1, -1};
  bit       odt_skip = 0;
  bit       phyupd_answer = 0;
  bit       phyupd_linger = 0;
  int       rd_dbi_low = 0;
  tb_line_t returned[$];
  int       failures = 0;
  int       alert_low_cycles = 0;
  int       cke_drop_phase = -1;
  logic [1:0] cke_drop_mask = 2'b00;

  // Slots are driven on the falling edge, so a command put after a rising
  // edge always lands in the next cycle whatever the process order.
  always @(negedge clk) begin
    data_t entry;
    now++;
    for (int p = 0; p < 4; p++) begin
      dfi_cs_n[p]      = slot[p].valid ? slot[p].cs_n : 2'b11;
      dfi_act_n[p]     = slot[p].valid ? slot[p].act_n : 1'b1;
      dfi_address[p]   = slot[p].valid ? slot[p].addr : '0;
      dfi_bg[p]        = slot[p].valid ? slot[p].bg : '0;
      dfi_ba[p]        = slot[p].valid ? slot[p].ba : '0;
      dfi_parity_in[p] = (slot[p].valid && cfg.parity != 0) ?
          ^{slot[p].act_n, slot[p].addr, slot[p].bg, slot[p].ba} : 1'b0;
      dfi_cke[p]       = (cke_drop_phase >= 0 && p >= cke_drop_phase) ?
          cke_level & ~cke_drop_mask : cke_level;
      if (slot[p].valid && slot[p].act_n && slot[p].addr[16:14] inside {3'b100, 3'b101}) begin
        int mask;
        mask = (slot[p].addr[16:14] == 3'b100) ?
            ((slot[p].cs_n == 2'b10) ? cfg.odt_wr0 : cfg.odt_wr1) :
            ((slot[p].cs_n == 2'b10) ? cfg.odt_rd0 : cfg.odt_rd1);
        if (odt_skip) odt_skip = 0;
        else for (int r = 0; r < 2; r++) if (mask[r]) odt_until[r] = 4 * now + p + 6;
      end
      for (int r = 0; r < 2; r++) dfi_odt[p][r] = (4 * now + p < odt_until[r]);
      dfi_reset_n[p]   = reset_level;
      slot[p].valid    = 0;
    end
    if (cke_drop_phase >= 0) begin
      cke_level      = cke_level & ~cke_drop_mask;
      cke_drop_phase = -1;
    end
    dfi_wrdata_en = 4'h0;
    if (wr_queue.size() > 0 && wr_queue[0].cycle == now) begin
      entry = wr_queue.pop_front();
      dfi_wrdata_en = 4'hf;
      for (int b = 0; b < 8; b++) begin
        logic [71:0] coded;
        logic [8:0]  dbi_n;
        if (entry.dbi) dbi_encode(entry.line[b], coded, dbi_n);
        else begin
          coded = entry.line[b];
          dbi_n = '1;
        end
        dfi_wrdata[b/2][72*(b%2)+:72]     = coded;
        dfi_wrdata_dbi_n[b/2][9*(b%2)+:9] = dbi_n;
      end
    end
    dfi_rddata_en = 4'h0;
    if (rd_queue.size() > 0 && rd_queue[0] == now) begin
      void'(rd_queue.pop_front());
      dfi_rddata_en = 4'hf;
    end
  end

  task automatic tick(int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  // Read bursts returned by the PHY
  always @(posedge clk) begin
    if (dfi_rddata_valid == 4'hf) begin
      tb_line_t line;
      for (int b = 0; b < 8; b++) begin
        line[b] = dfi_rddata[b/2][72*(b%2)+:72];
        if (u_phy.rank[0].rd_dbi_on()) line[b] = dbi_decode(line[b], dfi_rddata_dbi_n[b/2][9*(b%2)+:9]);
      end
      returned.push_back(line);
    end
    if (dfi_alert_n != 4'hf) alert_low_cycles++;
    if (dfi_rddata_valid == 4'hf && dfi_rddata_dbi_n != '1) rd_dbi_low++;
  end

  // PHY update acknowledge on a quiet bus
  always @(negedge clk) dfi_phyupd_ack = (phyupd_answer && dfi_phyupd_req) || phyupd_linger;

  function automatic void put(int p, int rank_mask, logic act_n, logic [17:0] addr, int bg, int ba);
    slot[p].valid = 1;
    slot[p].cs_n  = ~2'(rank_mask);
    slot[p].act_n = act_n;
    slot[p].addr  = addr;
    slot[p].bg    = 2'(bg);
    slot[p].ba    = 2'(ba);
  endfunction

  // Commands at their class phases in the next cycle
  function automatic void act(int rank, int bg, int ba, int row);
    put(cfg.act_phase, 1 << rank, 1'b0, 18'(row), bg, ba);
  endfunction

  function automatic void cas(bit write, bit ap, int rank, int bg, int ba, int col,
                              tb_line_t line = '0, bit with_data = 1, bit dbi = 0);
    logic [17:0] addr = '0;
    int p = write ? cfg.wr_phase : cfg.rd_phase;
    longint t = 4 * (now + 1) + p;
    addr[16:14] = write ? 3'b100 : 3'b101;
    addr[12]    = 1'b1;
    addr[10]    = ap;
    addr[9:0]   = 10'(col);
    put(p, 1 << rank, 1'b1, addr, bg, ba);
    if (write && with_data) begin
      data_t entry;
      entry.cycle = (t + cfg.phy_wrlat) / 4;
      entry.line  = line;
      entry.dbi   = dbi;
      wr_queue.push_back(entry);
    end
    if (!write) rd_queue.push_back((t + cfg.rddata_en) / 4);
  endfunction

  function automatic void maint(int rank_mask, logic [2:0] code, bit a10 = 0, int bg = 0,
                                int ba = 0, logic [13:0] op = '0);
    logic [17:0] addr = 18'(op);
    addr[16:14] = code;
    if (code != 3'b000) addr[10] = a10;
    put(cfg.pre_phase, rank_mask, 1'b1, addr, bg, ba);
  endfunction

  function automatic void mrs(int rank_mask, int index, logic [17:0] op);
    maint(rank_mask, 3'b000, 0, index >> 2, index & 3, op[13:0]);
  endfunction

  // REF with the CKE of the rank falling in its phase
  function automatic void sre(int rank);
    maint(1 << rank, 3'b001);
    cke_drop_phase = cfg.pre_phase;
    cke_drop_mask  = 2'(1 << rank);
  endfunction

  task automatic extras_after_srx(int count);
    tick(150);
    repeat (count) begin
      maint(1, 3'b001);
      tick(110);
    end
  endtask

  // Odd count at SRE, the first extra after SRX, then the second lost to a
  // parity error and an MRS after it so that the alert follows
  task automatic lose_second_extra(int wait_cycles, logic [17:0] mr5, output int base);
    maint(1, 3'b001);
    tick(110);
    sre(0);
    tick(20);
    cke_level = 2'b11;
    extras_after_srx(1);
    tick(wait_cycles);
    base = u_phy.error_count();
    u_phy.corrupt_parity_next(CmdRef);
    maint(1, 3'b001);
    tick(120);
    mrs(1, 5, mr5);
  endtask

  // Nine REF in the first interval, so eight pulled in, then SRE, three
  // intervals asleep and SRX. The grid puts those REF and the next one in
  // one interval, so the next REF is a ninth pulled in for a device that
  // keeps its credit through self-refresh, and for one that forgets it the
  // regular REF of that interval.
  task automatic credit_through_sr(bit forgets);
    longint done;
    longint start;
    longint first;
    int     base;
    string  reading;
    reading = "credit kept";
    if (forgets) reading = "credit forgotten";
    u_phy.rank[0].sr_forgets_credit = forgets;
    cfg.check_refresh = 0;
    done  = u_phy.rank[0].refs_done;
    start = u_phy.rank[0].ref_start_t;
    first = 4 * (now + 1) + cfg.pre_phase;
    if (first - start < done * (8001 + done)) tick(int'((done * (8001 + done) - first + start) / 4 + 1));
    first    = 4 * (now + 1) + cfg.pre_phase;
    cfg.refi = int'((first - start + 8000) / (done + 1) + 1);
    if ((first - start) / cfg.refi != done) $fatal(1, "credit grid: %0d intervals at the first REF, %0d REF",
                                                  (first - start) / cfg.refi, done);
    cfg.check_refresh = 1;
    base = u_phy.error_count();
    repeat (9) begin
      maint(1, 3'b001);
      tick(150);
    end
    sre(0);
    tick(20);
    tick(3 * cfg.refi / 4);
    cke_level = 2'b11;
    tick(150);
    expect_errors({"eight REF pulled in and three intervals in self-refresh, ", reading}, base, 0);
    maint(1, 3'b001);
    tick(150);
    expect_errors({"REF after SRX with eight pulled in before the SRE, ", reading}, base, !forgets);
    cfg.check_refresh = 0;
  endtask

  function automatic tb_line_t pattern(int seed);
    tb_line_t line;
    for (int b = 0; b < 8; b++) line[b] = {8'(seed + b), 32'(seed * 7919 + b), 32'(~(seed + 3 * b))};
    return line;
  endfunction

  task automatic expect_errors(string name, int base, bit want);
    int after = u_phy.error_count();
    if ((after > base) != want) begin
      failures++;
      $display("FAIL %s: model errors %0d -> %0d", name, base, after);
    end else begin
      $display("ok   %s (model errors %0d -> %0d)", name, base, after);
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    tb_mr_set_t mr;
    tb_line_t   line;
    int         base;
    int         order[7];
    longint     ref_start;
    longint     boundary;
    bit         forgets_arg;

    order             = '{3, 6, 5, 4, 2, 1, 0};
    cfg               = ddr4_3200();
    cfg.two_ranks     = 1;
    cfg.init_reset_ck = 64;
    cfg.init_cke_ck   = 64;
    mr                = mr_values(cfg);
    if (cfg_problem(cfg) != "") $fatal(1, "bad configuration: %s", cfg_problem(cfg));
    if (cfg_problem(ddr4_1600()) != "") $fatal(1, "bad DDR4-1600 preset: %s",
                                               cfg_problem(ddr4_1600()));
    if (mr_problem(cfg, mr) != "") $fatal(1, "bad MR values: %s", mr_problem(cfg, mr));
    if (mr_problem(ddr4_1600(), mr_values(ddr4_1600())) != "") $fatal(1, "bad DDR4-1600 MR values");

    // reset and DFI init
    tick(4);
    rst_n = 1'b1;
    dfi_init_start = 1'b1;
    while (!dfi_init_complete) tick();
    dfi_init_start = 1'b0;

    // power-up and mode registers
    tick(20);
    reset_level = 1'b1;
    tick(20);
    cke_level = 2'b11;
    tick(150);
    foreach (order[i]) begin
      mrs(3, order[i], mr[order[i]]);
      tick(3);
    end
    tick(7);
    maint(3, 3'b110, 1);
    tick(260);
    expect_errors("init sequence", 0, 0);

    // write, read back, backdoor
    base = u_phy.error_count();
    act(0, 0, 0, 5);
    tick();
    act(1, 1, 2, 7);
    tick(6);
    cas(1, 0, 0, 0, 0, 8, pattern(1));
    tick(2);
    cas(1, 0, 1, 1, 2, 16, pattern(2));
    tick(12);
    cas(0, 0, 0, 0, 0, 8);
    tick(3);
    cas(0, 0, 1, 1, 2, 16);
    tick(20);
    if (returned.size() != 2 || returned[0] != pattern(1) || returned[1] != pattern(2)) begin
      failures++;
      $display("FAIL read data: %0d bursts returned", returned.size());
    end
    if (u_phy.read_line(0, 0, 0, 5, 8) != pattern(1) || u_phy.read_line(1, 1, 2, 7, 16) != pattern(2)) begin
      failures++;
      $display("FAIL backdoor read");
    end
    u_phy.inject_bit_error(0, 0, 0, 5, 8, 3, 70);
    returned.delete();
    cas(0, 0, 0, 0, 0, 8);
    tick(20);
    line = pattern(1);
    line[3][70] = ~line[3][70];
    if (returned.size() != 1 || returned[0] != line) begin
      failures++;
      $display("FAIL injected bit error not returned");
    end
    expect_errors("write, read and backdoor", base, 0);

    // protocol and timing violations
    base = u_phy.error_count();
    cas(0, 0, 0, 2, 0, 0);
    tick(20);
    expect_errors("CAS to a closed bank", base, 1);

    base = u_phy.error_count();
    act(0, 0, 0, 9);
    tick(4);
    expect_errors("ACT to an open bank", base, 1);

    base = u_phy.error_count();
    cas(0, 0, 0, 0, 0, 0);
    tick();
    cas(0, 0, 0, 0, 0, 8);
    tick(20);
    expect_errors("tCCD_L", base, 1);

    base = u_phy.error_count();
    cas(0, 0, 0, 0, 0, 0);
    tick(2);
    cas(0, 0, 1, 1, 2, 8);
    tick(20);
    expect_errors("rank to rank read spacing", base, 0);

    base = u_phy.error_count();
    act(0, 3, 1, 1);
    tick();
    cas(0, 0, 0, 3, 1, 0);
    tick(20);
    expect_errors("tRCD", base, 1);

    base = u_phy.error_count();
    cas(1, 0, 0, 0, 0, 24, '0, 0);
    tick(20);
    expect_errors("missing write data", base, 1);

    base = u_phy.error_count();
    maint(1, 3'b010, 1);
    tick(30);
    expect_errors("PREA after tWR", base, 0);

    base = u_phy.error_count();
    act(0, 0, 0, 1);
    tick();
    act(0, 1, 0, 1);
    tick();
    act(0, 2, 0, 1);
    tick();
    act(0, 3, 0, 1);
    tick();
    act(0, 0, 1, 1);
    tick(4);
    expect_errors("tFAW", base, 1);
    tick(14);
    maint(1, 3'b010, 1);
    tick(30);

    base = u_phy.error_count();
    act(0, 0, 0, 1);
    tick();
    maint(1, 3'b010, 1);
    tick(30);
    expect_errors("tRAS", base, 1);

    // CA parity error, recovery and MR5 clear
    base = u_phy.error_count();
    alert_low_cycles = 0;
    u_phy.corrupt_parity_next(CmdAct);
    act(0, 2, 2, 3);
    tick(5);
    act(0, 2, 3, 3);
    tick();
    while (alert_low_cycles == 0 || dfi_alert_n != 4'hf) tick();
    if (u_phy.parity_error_count() != 1) begin
      failures++;
      $display("FAIL parity error count %0d", u_phy.parity_error_count());
    end
    mrs(1, 5, mr[5]);
    tick(10);
    expect_errors("MRS after ALERT_n rose but before tPAR_ALERT_PW(max)", base,
                  u_phy.rank[0].alert_high_t < u_phy.rank[0].busy_until - 4);
    tick(60);
    base = u_phy.error_count();
    mrs(1, 5, mr[5]);
    tick(10);
    act(0, 2, 2, 3);
    tick(6);
    cas(1, 0, 0, 2, 2, 0, pattern(9));
    tick(12);
    returned.delete();
    cas(0, 1, 0, 2, 2, 0);
    tick(30);
    if (returned.size() != 1 || returned[0] != pattern(9)) begin
      failures++;
      $display("FAIL data after parity recovery");
    end
    expect_errors("operation after parity recovery", base, 0);

    // write DBI
    base = u_phy.error_count();
    mr[5][11] = 1'b1;
    cfg.wr_dbi = 1;
    mrs(1, 5, mr[5]);
    tick(8);
    act(0, 1, 1, 4);
    tick(6);
    line = pattern(11);
    line[0][7:0] = 8'h01;
    cas(1, 0, 0, 1, 1, 0, line, 1, 1);
    tick(12);
    returned.delete();
    cas(0, 0, 0, 1, 1, 0);
    tick(20);
    if (returned.size() != 1 || returned[0] != line) begin
      failures++;
      $display("FAIL write DBI data");
    end
    expect_errors("write DBI", base, 0);
    base = u_phy.error_count();
    cas(1, 0, 0, 1, 1, 8, line, 1, 0);
    tick(20);
    expect_errors("write DBI rule", base, 1);

    // read DBI
    maint(1, 3'b010, 1);
    tick(10);
    base = u_phy.error_count();
    mr[5][12] = 1'b1;
    cfg = with_rd_dbi(cfg);
    mrs(1, 5, mr[5]);
    tick(8);
    act(0, 3, 3, 6);
    tick(6);
    line = pattern(12);
    line[5] = '0;
    cas(1, 0, 0, 3, 3, 16, line, 1, 1);
    tick(12);
    returned.delete();
    cas(0, 0, 0, 3, 3, 16);
    tick(20);
    if (returned.size() != 1 || returned[0] != line || rd_dbi_low == 0) begin
      failures++;
      $display("FAIL read DBI: %0d bursts, %0d with DBI_n low", returned.size(), rd_dbi_low);
    end
    expect_errors("read DBI", base, 0);

    // ODT
    base = u_phy.error_count();
    odt_skip = 1;
    cas(1, 0, 0, 3, 3, 24, line, 1, 1);
    tick(20);
    expect_errors("missing ODT", base, 1);

    // PHY update, answered and then ignored
    base = u_phy.error_count();
    phyupd_answer = 1;
    u_phy.enable_phyupd(5, 10);
    tick(100);
    if (u_phy.model.phyupd_count == 0) begin
      failures++;
      $display("FAIL no PHY update");
    end
    expect_errors("PHY update handshake", base, 0);
    phyupd_answer = 0;
    tick(100);
    u_phy.disable_phyupd();
    expect_errors("PHY update not acknowledged", base, 1);
    tick(20);

    // Controller update held by the PHY for 40 cycles, request dropped at 20.
    // The wait lets the last unanswered PHY request run out first.
    tick(80);
    base = u_phy.error_count();
    u_phy.set_update_hold(4, 16, 40, 40);
    dfi_ctrlupd_req = 1'b1;
    tick(20);
    dfi_ctrlupd_req = 1'b0;
    tick(50);
    expect_errors("dfi_ctrlupd_req dropped under the acknowledge", base, 1);

    // The same with the acknowledge forced by the test
    base = u_phy.error_count();
    u_phy.set_ctrlupd_forced(1);
    dfi_ctrlupd_req = 1'b1;
    tick(20);
    dfi_ctrlupd_req = 1'b0;
    tick(10);
    u_phy.set_ctrlupd_forced(0);
    expect_errors("dfi_ctrlupd_req dropped with the acknowledge forced", base, 0);

    // Request held through a full handshake
    base = u_phy.error_count();
    u_phy.set_update_hold(4, 16, 4, 4);
    dfi_ctrlupd_req = 1'b1;
    tick(12);
    dfi_ctrlupd_req = 1'b0;
    tick(10);
    expect_errors("controller update handshake", base, 0);

    // PRE in the first cycle of the request, before the acknowledge
    base = u_phy.error_count();
    dfi_ctrlupd_req = 1'b1;
    maint(1, 3'b010);
    tick(12);
    dfi_ctrlupd_req = 1'b0;
    tick(10);
    expect_errors("PRE with dfi_ctrlupd_req high", base, 1);

    // PRE after the PHY dropped its request, acknowledge still high
    base = u_phy.error_count();
    u_phy.set_update_hold(4, 4, 4, 16);
    phyupd_answer = 1;
    phyupd_linger = 1;
    u_phy.request_phyupd();
    tick(20);
    expect_errors("PHY update with a late acknowledge fall", base, 0);
    maint(1, 3'b010);
    tick(2);
    phyupd_linger = 0;
    tick(10);
    expect_errors("PRE with dfi_phyupd_ack high after the request fell", base, 1);

    // Acknowledge dropped while the PHY still requests
    base = u_phy.error_count();
    u_phy.set_update_hold(40, 40, 4, 16);
    u_phy.request_phyupd();
    tick(10);
    phyupd_answer = 0;
    tick(50);
    expect_errors("dfi_phyupd_ack dropped under the request", base, 1);
    u_phy.set_update_hold(4, 16, 4, 16);
    tick(20);

    // Power-down of rank 1 entered and left outside any update
    base = u_phy.error_count();
    cke_level = 2'b01;
    tick(6);
    cke_level = 2'b11;
    tick(10);
    expect_errors("PDE and PDX outside an update", base, 0);

    // PDE in the first cycle of a controller update
    base = u_phy.error_count();
    dfi_ctrlupd_req = 1'b1;
    cke_level = 2'b01;
    while (!dfi_ctrlupd_ack) tick();
    while (dfi_ctrlupd_ack) tick();
    dfi_ctrlupd_req = 1'b0;
    tick(6);
    cke_level = 2'b11;
    tick(10);
    expect_errors("PDE in the first cycle of dfi_ctrlupd_req", base, 1);

    // PDE in the cycle the request falls
    base = u_phy.error_count();
    dfi_ctrlupd_req = 1'b1;
    while (!dfi_ctrlupd_ack) tick();
    while (dfi_ctrlupd_ack) tick();
    dfi_ctrlupd_req = 1'b0;
    cke_level = 2'b01;
    tick(6);
    cke_level = 2'b11;
    tick(10);
    expect_errors("PDE in the cycle dfi_ctrlupd_req falls", base, 0);

    // PDX while dfi_phyupd_ack is high
    base = u_phy.error_count();
    cke_level = 2'b01;
    tick(6);
    u_phy.set_update_hold(20, 20, 4, 16);
    phyupd_answer = 1;
    u_phy.request_phyupd();
    while (!dfi_phyupd_ack) tick();
    tick(4);
    cke_level = 2'b11;
    while (dfi_phyupd_ack) tick();
    tick(10);
    phyupd_answer = 0;
    u_phy.set_update_hold(4, 16, 4, 16);
    expect_errors("PDX with dfi_phyupd_ack high", base, 1);

    // refresh deadline
    base = u_phy.error_count();
    cfg.check_refresh = 1;
    cfg.refi = 16;
    tick(10);
    expect_errors("refresh deadline", base, 1);
    cfg.check_refresh = 0;

    // pull-in limit of the device count
    cfg.refi = 1_000_000;
    maint(1, 3'b010, 1);
    tick(30);
    base = u_phy.error_count();
    cfg.check_refresh = 1;
    repeat (9) begin
      maint(1, 3'b001);
      tick(150);
    end
    expect_errors("nine REF within the first interval", base, 0);

    // Interval made to end exactly on the clock of the tenth REF
    cfg.refi = int'(4 * (now + 1) + cfg.pre_phase - u_phy.rank[0].ref_start_t);
    maint(1, 3'b001);
    tick(150);
    expect_errors("tenth REF on the first clock of the second interval", base, 0);
    maint(1, 3'b001);
    tick(150);
    expect_errors("eleventh REF inside the second interval", base, 1);

    // postpone limit at the end of an interval
    base      = u_phy.error_count();
    ref_start = u_phy.rank[0].ref_start_t;
    cfg.refi  = int'((4 * now + 2000 - ref_start) / 19 + 1);
    boundary  = ref_start + 20 * longint'(cfg.refi);
    tick(int'((boundary - 8) / 4 - now));
    expect_errors("eleven REF at the end of the nineteenth interval", base, 0);
    tick(int'(boundary / 4 - 1 - now));
    put(int'(boundary % 4), 1, 1'b1, 18'h04000, 0, 0);
    tick(150);
    expect_errors("eleven REF at the end of the twentieth interval, REF on the next clock", base, 1);
    cfg.check_refresh = 0;

    // pulled-in credit through self-refresh, as the plusarg selects and then the other way
    forgets_arg = $test$plusargs("SR_FORGETS_CREDIT");
    if (u_phy.rank[0].sr_forgets_credit != forgets_arg || u_phy.rank[1].sr_forgets_credit != forgets_arg) begin
      failures++;
      $display("FAIL +SR_FORGETS_CREDIT %0d, ranks take %0d and %0d", forgets_arg,
               u_phy.rank[0].sr_forgets_credit, u_phy.rank[1].sr_forgets_credit);
    end
    credit_through_sr(forgets_arg);
    credit_through_sr(!forgets_arg);
    u_phy.rank[0].sr_forgets_credit = forgets_arg;

    // extras after self-refresh in 2x mode
    base = u_phy.error_count();
    mr[3][8:6]   = 3'b001;
    cfg.ref_mode = 2;
    cfg.refi     = 2000;
    mrs(1, 3, mr[3]);
    tick(10);
    maint(1, 3'b001);
    tick(110);
    sre(0);
    tick(20);
    cke_level = 2'b11;
    extras_after_srx(2);
    tick(700);
    expect_errors("two extra REF2x after an SRE at an odd count", base, 0);

    base = u_phy.error_count();
    maint(1, 3'b001);
    tick(110);
    sre(0);
    tick(20);
    cke_level = 2'b11;
    tick(700);
    expect_errors("extra REF2x still owed one interval after SRX", base, 1);
    extras_after_srx(2);

    // an ignored SRE leaves the count
    maint(1, 3'b001);
    tick(110);
    base = u_phy.error_count();
    u_phy.corrupt_parity_next(CmdSre);
    sre(0);
    tick(20);
    cke_level = 2'b11;
    tick(120);
    mrs(1, 5, mr[5]);
    tick(10);
    expect_errors("SRE with a parity error", base, 0);
    sre(0);
    tick(20);
    cke_level = 2'b11;
    tick(700);
    expect_errors("extras owed by the count from before an ignored SRE", base, 1);
    extras_after_srx(2);

    // extra lost to a parity error, sent after the SRX deadline
    lose_second_extra(240, mr[5], base);
    tick(180);
    maint(1, 3'b001);
    tick(110);
    expect_errors("lost extra REF2x sent within one interval of the alert", base, 0);

    lose_second_extra(0, mr[5], base);
    tick(1200);
    expect_errors("lost extra REF2x never sent", base, 1);
    maint(1, 3'b001);
    tick(110);
    tick(40);
    mr[3][8:6]   = 3'b000;
    cfg.ref_mode = 1;
    mrs(1, 3, mr[3]);
    tick(10);

    // ignored command while in reset and CAS base CKE
    base = u_phy.error_count();
    reset_level = 1'b0;
    tick(2);
    maint(1, 3'b110, 1);
    tick(3);
    expect_errors("command while RESET_n is low", base, 1);

    // init order after a DRAM reset
    base = u_phy.error_count();
    cke_level = 2'b00;
    tick(20);
    reset_level = 1'b1;
    tick(20);
    cke_level = 2'b11;
    tick(150);
    mrs(3, 6, mr[6]);
    tick(4);
    expect_errors("mode registers out of order", base, 1);

    u_phy.report();
    $display("%s: models self-test, %0d failures", failures == 0 ? "PASS" : "FAIL", failures);
    $finish;
  end

endmodule
