// =============================================================================
// tb_top.sv : top-level testbench of the controller
// =============================================================================

`timescale 1ps / 1ps

module tb_top;
  import opd_pkg::*;
  import tb_dram_pkg::*;
  import tb_pkg::*;

  localparam int ClkPeriod = 2500;
  localparam int Settle = 200;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(ClkPeriod / 2) clk = ~clk;

  // Reset falls after time 0, so that the asynchronous reset sees an edge
  initial #1 rst_n = 1'b0;

  always @(posedge clk) tb_log::cycle++;

  // ===========================================================================
  // Design
  // ===========================================================================

  opd_axi_req_t [ NumPorts-1:0]               axi_req;
  opd_axi_rsp_t [ NumPorts-1:0]               axi_rsp;
  opd_apb_req_t                               apb_req;
  opd_apb_rsp_t                               apb_rsp;

  logic         [DfiPhases-1:0][DfiAddrW-1:0] dfi_address;
  logic         [DfiPhases-1:0][     BgW-1:0] dfi_bg;
  logic         [DfiPhases-1:0][     BaW-1:0] dfi_ba;
  logic         [DfiPhases-1:0]               dfi_act_n;
  logic         [DfiPhases-1:0][MaxRanks-1:0] dfi_cs_n;
  logic         [DfiPhases-1:0][MaxRanks-1:0] dfi_cke;
  logic         [DfiPhases-1:0][MaxRanks-1:0] dfi_odt;
  logic         [DfiPhases-1:0]               dfi_reset_n;
  logic         [DfiPhases-1:0]               dfi_parity_in;
  logic         [DfiPhases-1:0]               dfi_alert_n;
  logic         [DfiPhases-1:0]               dfi_wrdata_en;
  logic         [DfiPhases-1:0][DfiDataW-1:0] dfi_wrdata;
  logic         [DfiPhases-1:0][ DfiDbiW-1:0] dfi_wrdata_dbi_n;
  logic         [DfiPhases-1:0]               dfi_rddata_en;
  logic         [DfiPhases-1:0]               dfi_rddata_valid;
  logic         [DfiPhases-1:0][DfiDataW-1:0] dfi_rddata;
  logic         [DfiPhases-1:0][ DfiDbiW-1:0] dfi_rddata_dbi_n;
  logic                                       dfi_init_start;
  logic                                       dfi_init_complete;
  logic                                       dfi_ctrlupd_req;
  logic                                       dfi_ctrlupd_ack;
  logic                                       dfi_phyupd_req;
  logic         [          1:0]               dfi_phyupd_type;
  logic                                       dfi_phyupd_ack;
  logic                                       dfi_lp_ctrl_req;
  logic         [          3:0]               dfi_lp_ctrl_wakeup;
  logic                                       dfi_lp_ctrl_ack;
  logic                                       phy_ctrlupd_ack;
  logic                                       phy_lp_ctrl_ack;
  logic                                       irq;

  tb_dram_cfg_t                               dram_cfg;

  // Reduced queue and buffer sizes
`ifdef OPD_TB_SIZES_SMALL
  localparam int unsigned RdqEntries = 16;
  localparam int unsigned WrqEntries = 16;
  localparam int unsigned RobEntries = 16;
  localparam int unsigned ReadBursts = 16;
`else
  localparam int unsigned RdqEntries = RdqDepth;
  localparam int unsigned WrqEntries = WrqDepth;
  localparam int unsigned RobEntries = RobDepth;
  localparam int unsigned ReadBursts = PortBursts;
`endif

  // Burst entries kept for urgent reads at every size
  localparam int unsigned UrgentBursts = 4;

  // Reorder-buffer lines that normal reads of a port can hold
  localparam int unsigned NormalRobLines = RobEntries - RobEntries * 12 / 32;

  opd_top #(
      .RdqEntries(RdqEntries),
      .WrqEntries(WrqEntries),
      .RobEntries(RobEntries),
      .ReadBursts(ReadBursts)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .axi_req_i           (axi_req),
      .axi_rsp_o           (axi_rsp),
      .apb_req_i           (apb_req),
      .apb_rsp_o           (apb_rsp),
      .dfi_address_o       (dfi_address),
      .dfi_bg_o            (dfi_bg),
      .dfi_ba_o            (dfi_ba),
      .dfi_act_n_o         (dfi_act_n),
      .dfi_cs_n_o          (dfi_cs_n),
      .dfi_cke_o           (dfi_cke),
      .dfi_odt_o           (dfi_odt),
      .dfi_reset_n_o       (dfi_reset_n),
      .dfi_parity_in_o     (dfi_parity_in),
      .dfi_alert_n_i       (dfi_alert_n),
      .dfi_wrdata_en_o     (dfi_wrdata_en),
      .dfi_wrdata_o        (dfi_wrdata),
      .dfi_wrdata_dbi_n_o  (dfi_wrdata_dbi_n),
      .dfi_rddata_en_o     (dfi_rddata_en),
      .dfi_rddata_valid_i  (dfi_rddata_valid),
      .dfi_rddata_i        (dfi_rddata),
      .dfi_rddata_dbi_n_i  (dfi_rddata_dbi_n),
      .dfi_init_start_o    (dfi_init_start),
      .dfi_init_complete_i (dfi_init_complete),
      .dfi_ctrlupd_req_o   (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack_i   (dfi_ctrlupd_ack),
      .dfi_phyupd_req_i    (dfi_phyupd_req),
      .dfi_phyupd_type_i   (dfi_phyupd_type),
      .dfi_phyupd_ack_o    (dfi_phyupd_ack),
      .dfi_lp_ctrl_req_o   (dfi_lp_ctrl_req),
      .dfi_lp_ctrl_wakeup_o(dfi_lp_ctrl_wakeup),
      .dfi_lp_ctrl_ack_i   (dfi_lp_ctrl_ack),
      .irq_o               (irq)
  );

  // ===========================================================================
  // PHY and devices
  // ===========================================================================

  tb_dfi_phy u_phy (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (dram_cfg),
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
      .dfi_ctrlupd_ack   (phy_ctrlupd_ack),
      .dfi_phyupd_req    (dfi_phyupd_req),
      .dfi_phyupd_type   (dfi_phyupd_type),
      .dfi_phyupd_ack    (dfi_phyupd_ack),
      .dfi_lp_ctrl_req   (dfi_lp_ctrl_req),
      .dfi_lp_ctrl_wakeup(dfi_lp_ctrl_wakeup),
      .dfi_lp_ctrl_ack   (phy_lp_ctrl_ack)
  );

  // Acknowledges that a test drives in place of the PHY
  bit ctrlupd_ack_held = 1'b0;
  bit ctrlupd_ack_value = 1'b0;
  bit lp_ctrl_ack_held = 1'b0;
  bit lp_ctrl_ack_value = 1'b0;

  assign dfi_ctrlupd_ack = ctrlupd_ack_held ? ctrlupd_ack_value : phy_ctrlupd_ack;
  assign dfi_lp_ctrl_ack = lp_ctrl_ack_held ? lp_ctrl_ack_value : phy_lp_ctrl_ack;

  tb_dfi_monitor u_mon (
      .clk             (clk),
      .rst_n           (rst_n),
      .dfi_address     (dfi_address),
      .dfi_bg          (dfi_bg),
      .dfi_ba          (dfi_ba),
      .dfi_act_n       (dfi_act_n),
      .dfi_cs_n        (dfi_cs_n),
      .dfi_cke         (dfi_cke),
      .dfi_wrdata_en   (dfi_wrdata_en),
      .dfi_rddata_en   (dfi_rddata_en),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_ctrlupd_req (dfi_ctrlupd_req),
      .dfi_phyupd_ack  (dfi_phyupd_ack)
  );

  // ===========================================================================
  // Bus interfaces
  // ===========================================================================

  virtual tb_axi_if axi_vif [NumPorts];
  virtual tb_apb_if apb_vif;

  for (genvar p = 0; p < NumPorts; p++) begin : g_axi
    tb_axi_if u_if (
        .clk_i (clk),
        .rst_ni(rst_n)
    );
    assign axi_req[p] = u_if.req;
    assign u_if.rsp   = axi_rsp[p];
    initial axi_vif[p] = u_if;
  end

  tb_apb_if u_apb_if (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  assign apb_req      = u_apb_if.req;
  assign u_apb_if.rsp = apb_rsp;
  initial apb_vif = u_apb_if;

  // ===========================================================================
  // Environment
  // ===========================================================================

  tb_addr_map   map;
  tb_ref_model  model;
  tb_row_audit  audit;
  tb_axi_master master                 [NumPorts];
  tb_apb_master apb;
  tb_traffic    traffic;
  tb_rng        rng;
  tb_ctrl_t     ctrl;
  string        test_name;
  int unsigned  seed;
  longint       watchdog_limit = 20000;
  longint       max_cycles = 3_000_000;
  bit           env_ready;
  bit           finished;
  bit           stop_at_error;

  function automatic bit busy();
    foreach (master[p]) if (!master[p].idle()) return 1'b1;
    return apb.current != null || apb.queue.size() != 0;
  endfunction

  // One step per cycle: drive at the falling edge, sample once settled
  initial begin
    wait (env_ready);
    forever begin
      @(negedge clk);
      foreach (master[p]) master[p].drive();
      apb.drive();
      #(Settle);
      foreach (master[p]) master[p].sample();
      apb.sample();
      u_mon.work_open = 1'b0;
      foreach (master[p]) if (master[p].accepted() != 0) u_mon.work_open = 1'b1;
      if (!busy()) tb_log::note_progress();
      if (!finished && tb_log::cycle - tb_log::progress > watchdog_limit) begin
        tb_log::error($sformatf("watchdog: no progress for %0d cycles", watchdog_limit));
        finish_test();
      end
      if (!finished && tb_log::cycle > max_cycles) begin
        tb_log::error($sformatf("test ran past %0d cycles", max_cycles));
        finish_test();
      end

      // A mutant run ends at its first failed check, because the verdict is already known
      if (!finished && stop_at_error && tb_log::errors != 0) finish_test();
    end
  end

  // REF, ZQCS, update time and issued writes for the model, and row use
  always @(negedge clk) begin
    if (!rst_n && env_ready) audit.reset();
    if (rst_n && env_ready) begin
      for (int p = 0; p < DfiPhases; p++) begin
        audit.note_command(u_mon.decode(p), longint'(tb_log::cycle));
        model.note_command(u_mon.decode(p), longint'(tb_log::cycle));
        for (int r = 0; r < MaxRanks; r++) begin
          if (!dfi_cs_n[p][r] && dfi_act_n[p] && dfi_address[p][16:14] == 3'b110 &&
              !dfi_address[p][10])
            model.zq_seen[r]++;
          if (!dfi_cs_n[p][r] && dfi_act_n[p] && dfi_address[p][16:14] == 3'b001 && dfi_cke[p][r])
            model.note_refresh(r, longint'(tb_log::cycle));
        end
      end
      model.note_update(dfi_ctrlupd_req || dfi_phyupd_ack, longint'(tb_log::cycle));
    end
  end

  `include "tb_tests.svh"
  `include "tb_alert_timing.svh"

  initial begin : main
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    stop_at_error = $test$plusargs("STOP_AT_ERROR");

    dram_cfg      = ddr4_3200();
    ctrl          = ctrl_defaults();
    rng           = new(64'(seed) * 64'd7919);
    map           = new();
    model         = new(map);
    audit         = new(model);
    audit.checked = $test$plusargs("ROW_AUDIT_CHECK");
    traffic       = new(64'(seed) * 64'd104729 + 64'd3, model);
    apb           = new(apb_vif);
    foreach (master[p]) master[p] = new(axi_vif[p], p, 64'(seed), model);
    foreach (master[p]) begin
      master[p].urgent_bursts = ReadBursts;
      master[p].normal_bursts = ReadBursts - UrgentBursts;
    end
    model.normal_buffer_lines = NormalRobLines;
    tb_ecc::init();
    env_ready = 1'b1;

    $display("TEST %s seed %0d", test_name, seed);
    run_test(test_name);
    finish_test();
  end

endmodule
