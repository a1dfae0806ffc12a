// =============================================================================
// tb_netlist_x.sv : netlist leaves reset with known controls
// =============================================================================

`timescale 1ns / 1ps

module tb_netlist_x;
  import opd_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 64;

  logic                                          clk = 1'b0;
  logic                                          rst_n;
  opd_axi_req_t [NumPorts-1:0]                   axi_req;
  opd_axi_rsp_t [NumPorts-1:0]                   axi_rsp;
  opd_apb_req_t                                  apb_req;
  opd_apb_rsp_t                                  apb_rsp;
  logic         [DfiPhases-1:0][DfiAddrW-1:0]    dfi_address;
  logic         [DfiPhases-1:0][BgW-1:0]         dfi_bg;
  logic         [DfiPhases-1:0][BaW-1:0]         dfi_ba;
  logic         [DfiPhases-1:0]                  dfi_act_n;
  logic         [DfiPhases-1:0][MaxRanks-1:0]    dfi_cs_n;
  logic         [DfiPhases-1:0][MaxRanks-1:0]    dfi_cke;
  logic         [DfiPhases-1:0][MaxRanks-1:0]    dfi_odt;
  logic         [DfiPhases-1:0]                  dfi_reset_n;
  logic         [DfiPhases-1:0]                  dfi_parity_in;
  logic         [DfiPhases-1:0]                  dfi_wrdata_en;
  logic         [DfiPhases-1:0][DfiDataW-1:0]    dfi_wrdata;
  logic         [DfiPhases-1:0][DfiDbiW-1:0]     dfi_wrdata_dbi_n;
  logic         [DfiPhases-1:0]                  dfi_rddata_en;
  logic                                          dfi_init_start;
  logic                                          dfi_ctrlupd_req;
  logic                                          dfi_phyupd_ack;
  logic                                          dfi_lp_ctrl_req;
  logic         [3:0]                            dfi_lp_ctrl_wakeup;
  logic                                          irq;

  always #1.25 clk = ~clk;

  opd_top u_dut (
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
      .dfi_alert_n_i       ('1),
      .dfi_wrdata_en_o     (dfi_wrdata_en),
      .dfi_wrdata_o        (dfi_wrdata),
      .dfi_wrdata_dbi_n_o  (dfi_wrdata_dbi_n),
      .dfi_rddata_en_o     (dfi_rddata_en),
      .dfi_rddata_valid_i  ('0),
      .dfi_rddata_i        ('0),
      .dfi_rddata_dbi_n_i  ('1),
      .dfi_init_start_o    (dfi_init_start),
      .dfi_init_complete_i (1'b1),
      .dfi_ctrlupd_req_o   (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack_i   (1'b0),
      .dfi_phyupd_req_i    (1'b0),
      .dfi_phyupd_type_i   (2'b00),
      .dfi_phyupd_ack_o    (dfi_phyupd_ack),
      .dfi_lp_ctrl_req_o   (dfi_lp_ctrl_req),
      .dfi_lp_ctrl_wakeup_o(dfi_lp_ctrl_wakeup),
      .dfi_lp_ctrl_ack_i   (1'b0),
      .irq_o               (irq)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================

  logic [255:0] controls;
  logic         dfi_idle;
  int unsigned  unknown;
  int unsigned  busy;

  always_comb begin
    controls = {dfi_act_n, dfi_cs_n, dfi_cke, dfi_odt, dfi_reset_n, dfi_wrdata_en, dfi_rddata_en,
                dfi_init_start, dfi_ctrlupd_req, dfi_phyupd_ack, dfi_lp_ctrl_req,
                dfi_lp_ctrl_wakeup, irq, apb_rsp.pready, apb_rsp.pslverr};
    for (int p = 0; p < NumPorts; p++) begin
      controls = {controls, axi_rsp[p].aw_ready, axi_rsp[p].w_ready, axi_rsp[p].b_valid,
                  axi_rsp[p].ar_ready, axi_rsp[p].r_valid};
    end
  end

  // No DFI command, write or read while in reset
  assign dfi_idle = (dfi_cs_n === '1) && (dfi_cke === '0) && (dfi_reset_n === '0) &&
                    (dfi_wrdata_en === '0) && (dfi_rddata_en === '0);

  // ===========================================================================
  // Reset from X, then idle inputs
  // ===========================================================================

  initial begin
    axi_req = '0;
    apb_req = '0;
    rst_n   = 1'b0;
    busy    = 0;
    repeat (ResetCycles) begin
      @(negedge clk);
      if (!dfi_idle) begin
        busy++;
        if (busy <= 4) $display("xcheck: DFI not idle in reset at %0t", $time);
      end
    end
    @(posedge clk);
    rst_n   = 1'b1;
    unknown = 0;
    repeat (CheckCycles) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        unknown++;
        if (unknown <= 4) $display("xcheck: unknown control output %b at %0t", controls, $time);
      end
    end
    if (busy != 0) $display("xcheck: FAIL, %0d reset cycles with the DFI not idle", busy);
    if (unknown != 0) $display("xcheck: FAIL, %0d cycles with an unknown control output", unknown);
    if (busy == 0 && unknown == 0) $display("xcheck: pass");
    $finish;
  end

endmodule
