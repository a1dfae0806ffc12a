// =============================================================================
// opd_timing_rank.sv : power state and timing state of one rank
// =============================================================================

module opd_timing_rank
  import opd_pkg::*;
#(
  parameter int unsigned TimerW = 12
) (
  input logic clk_i,
  input logic rst_ni,

  // Rule gaps and phases
  input logic [TimerW-1:0] gap_faw_i,
  input logic [TimerW-1:0] gap_rfc_i,
  input logic [TimerW-1:0] gap_mod_i,
  input logic [TimerW-1:0] gap_mrd_i,
  input logic [TimerW-1:0] gap_zqcs_i,
  input logic [TimerW-1:0] gap_zqoper_i,
  input logic [TimerW-1:0] gap_xp_i,
  input logic [TimerW-1:0] gap_xs_i,
  input logic [TimerW-1:0] gap_xsdll_i,
  input logic [TimerW-1:0] gap_cke_i,
  input logic [TimerW-1:0] gap_ckesr_i,
  input logic [TimerW-1:0] gap_rd_pden_i,
  input logic [TimerW-1:0] gap_wr_pden_i,
  input logic [TimerW-1:0] gap_wra_pden_i,
  input logic [       1:0] act_phase_i,
  input logic [       1:0] rd_phase_i,
  input logic [       1:0] wr_phase_i,
  input logic [       1:0] pre_phase_i,

  // Commands of the current pick to this rank
  input logic act_i,
  input logic rd_i,
  input logic wr_i,
  input logic auto_pre_i,
  input logic refresh_i,
  input logic mrs_i,
  input logic zqcs_i,
  input logic zqcl_i,
  input logic pde_i,
  input logic pdx_i,
  input logic sre_i,
  input logic srx_i,

  // Rank terms of the readiness for the next cycle
  output logic act_ok_o,
  output logic rd_ok_o,
  output logic wr_ok_o,
  output logic maint_ok_o,
  output logic mrs_ok_o,
  output logic pde_ok_o,
  output logic sre_ok_o,
  output logic pdx_ok_o,
  output logic srx_ok_o
);

  typedef enum logic [1:0] {
    PwrActive      = 2'd0,
    PwrDown        = 2'd1,
    PwrSelfRefresh = 2'd2
  } power_e;

  // Follower order of the four-target counters
  localparam int unsigned ToAct = 0;
  localparam int unsigned ToRd = 1;
  localparam int unsigned ToWr = 2;
  localparam int unsigned ToMaint = 3;

  power_e            power_q;
  power_e            power_d;
  logic              active;

  logic   [3:0][1:0] phase_all;
  logic   [3:0]      rfc_ok;
  logic   [3:0]      mod_ok;
  logic   [3:0]      zq_ok;
  logic   [3:0]      xp_ok;
  logic   [2:0]      xs_ok;
  logic              xsdll_ok;
  logic              mrd_ok;
  logic              cke_ok;
  logic              pden_ok;
  logic              entry_ok;
  logic              faw_ok;
  logic   [3:0]      common_ok;

  assign phase_all = {pre_phase_i, wr_phase_i, rd_phase_i, act_phase_i};

  // ===========================================================================
  // Power state
  // ===========================================================================

  always_comb begin
    power_d = power_q;
    if (pde_i) begin
      power_d = PwrDown;
    end else if (sre_i) begin
      power_d = PwrSelfRefresh;
    end else if (pdx_i || srx_i) begin
      power_d = PwrActive;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_q <= PwrActive;
    end else begin
      power_q <= power_d;
    end
  end

  assign active = (power_d == PwrActive);

  // ===========================================================================
  // Rules toward every command
  // ===========================================================================

  // REF
  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (1),
    .NumTargets(4)
  ) u_rfc (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  (gap_rfc_i),
    .load_i (refresh_i),
    .phase_i(phase_all),
    .ok_o   (rfc_ok)
  );

  // MRS to any other command
  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (1),
    .NumTargets(4)
  ) u_mod (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  (gap_mod_i),
    .load_i (mrs_i),
    .phase_i(phase_all),
    .ok_o   (mod_ok)
  );

  // ZQCS and ZQCL
  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (2),
    .NumTargets(4)
  ) u_zq (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  ({gap_zqoper_i, gap_zqcs_i}),
    .load_i ({zqcl_i, zqcs_i}),
    .phase_i(phase_all),
    .ok_o   (zq_ok)
  );

  // PDX
  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (1),
    .NumTargets(4)
  ) u_xp (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  (gap_xp_i),
    .load_i (pdx_i),
    .phase_i(phase_all),
    .ok_o   (xp_ok)
  );

  // SRX to everything but a read, which waits tXSDLL instead
  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (1),
    .NumTargets(3)
  ) u_xs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  (gap_xs_i),
    .load_i (srx_i),
    .phase_i({pre_phase_i, wr_phase_i, act_phase_i}),
    .ok_o   (xs_ok)
  );

  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (1),
    .NumTargets(1)
  ) u_xsdll (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  (gap_xsdll_i),
    .load_i (srx_i),
    .phase_i(rd_phase_i),
    .ok_o   (xsdll_ok)
  );

  // ===========================================================================
  // Rules toward single commands
  // ===========================================================================

  // MRS to MRS
  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (1),
    .NumTargets(1)
  ) u_mrd (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  (gap_mrd_i),
    .load_i (mrs_i),
    .phase_i(pre_phase_i),
    .ok_o   (mrd_ok)
  );

  // Minimum CKE pulse, low after PDE and SRE and high after PDX and SRX
  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (4),
    .NumTargets(1)
  ) u_cke (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  ({gap_cke_i, gap_cke_i, gap_ckesr_i, gap_cke_i}),
    .load_i ({srx_i, pdx_i, sre_i, pde_i}),
    .phase_i(pre_phase_i),
    .ok_o   (cke_ok)
  );

  // RD, WR and WRA to PDE and SRE, so no burst or write recovery is cut by CKE
  opd_timing_count #(
    .TimerW    (TimerW),
    .NumLoads  (3),
    .NumTargets(1)
  ) u_pden (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .gap_i  ({gap_wra_pden_i, gap_wr_pden_i, gap_rd_pden_i}),
    .load_i ({wr_i && auto_pre_i, wr_i && !auto_pre_i, rd_i}),
    .phase_i(pre_phase_i),
    .ok_o   (pden_ok)
  );

  opd_faw_window #(
    .TimerW(TimerW)
  ) u_faw (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .gap_faw_i  (gap_faw_i),
    .act_phase_i(act_phase_i),
    .act_i      (act_i),
    .ok_o       (faw_ok)
  );

  // ===========================================================================
  // Rank terms
  // ===========================================================================

  assign common_ok  = {4{active}} & rfc_ok & zq_ok & xp_ok;

  assign act_ok_o   = common_ok[ToAct] && mod_ok[ToAct] && xs_ok[0] && faw_ok;
  assign rd_ok_o    = common_ok[ToRd] && mod_ok[ToRd] && xsdll_ok;
  assign wr_ok_o    = common_ok[ToWr] && mod_ok[ToWr] && xs_ok[1];
  assign maint_ok_o = common_ok[ToMaint] && mod_ok[ToMaint] && xs_ok[2];
  assign mrs_ok_o   = common_ok[ToMaint] && mrd_ok && xs_ok[2];
  assign sre_ok_o   = maint_ok_o && pden_ok && cke_ok;
  assign pdx_ok_o   = (power_d == PwrDown) && cke_ok;
  assign srx_ok_o   = (power_d == PwrSelfRefresh) && cke_ok;

  // Power-down entry may overlap a refresh and follows PDX after tCKE alone, so
  // tRFC and tXP are left out here. The REF counter keeps running and still
  // holds every command after PDX.
  assign entry_ok   = active && zq_ok[ToMaint] && mod_ok[ToMaint] && xs_ok[2];
  assign pde_ok_o   = entry_ok && pden_ok && cke_ok;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_power_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    power_q inside {PwrActive, PwrDown, PwrSelfRefresh});

  a_one_maint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {refresh_i, mrs_i, zqcs_i, zqcl_i, pde_i, pdx_i, sre_i, srx_i}
  ));

  a_asleep_exit_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (power_q != PwrActive)
      |-> !(act_i || rd_i || wr_i || refresh_i || mrs_i || zqcs_i || zqcl_i || pde_i || sre_i));

  a_pdx_from_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pdx_i |-> (power_q == PwrDown));

  a_srx_from_self_refresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) srx_i |-> (power_q == PwrSelfRefresh));
`endif

endmodule
