// =============================================================================
// tb_dfi_phy.sv : DFI 1:4 PHY model with two DDR4 ranks
// =============================================================================
//
// Interface notes (shared with the top-level testbench):
//   Ports mirror the DFI ports of opd_top without the _o and _i suffixes.
//   Test calls: error_count(), parity_error_count(), report(),
//   corrupt_parity_next(kind, skip), corrupt_parity_from(kind, t),
//   extra_refresh_owed(), owing_entries(), enable_phyupd(min_gap, max_gap),
//   disable_phyupd(), request_phyupd(), set_update_hold(), set_ctrlupd_forced(),
//   phyupd_idle(), read_line(), write_line(), inject_bit_error(),
//   cmd_count(), cas_gap_min(), cas_gap_other_bg(), clear_counters(),
//   set_verbose(). The plusarg +PHYUPD enables PHY update requests with gaps
//   of 200 to 2000 cycles. The behaviour lives in the class tb_dfi_phy_model,
//   because module functions are inlined and the C++ build grows with them.

module tb_dfi_phy
  import tb_dram_pkg::*;
#(
  parameter int TrainCycles     = 50,
  parameter int PhyupdAckLimit  = 4096,
  parameter int CtrlupdAckDelay = 2,
  parameter int LpAckDelay      = 3
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  tb_dram_cfg_t          cfg,

  // command
  input  logic [3:0][17:0]      dfi_address,
  input  logic [3:0][1:0]       dfi_bg,
  input  logic [3:0][1:0]       dfi_ba,
  input  logic [3:0]            dfi_act_n,
  input  logic [3:0][1:0]       dfi_cs_n,
  input  logic [3:0][1:0]       dfi_cke,
  input  logic [3:0][1:0]       dfi_odt,
  input  logic [3:0]            dfi_reset_n,
  input  logic [3:0]            dfi_parity_in,
  output logic [3:0]            dfi_alert_n,

  // write data
  input  logic [3:0]            dfi_wrdata_en,
  input  logic [3:0][143:0]     dfi_wrdata,
  input  logic [3:0][17:0]      dfi_wrdata_dbi_n,

  // read data
  input  logic [3:0]            dfi_rddata_en,
  output logic [3:0]            dfi_rddata_valid,
  output logic [3:0][143:0]     dfi_rddata,
  output logic [3:0][17:0]      dfi_rddata_dbi_n,

  // status, update and low power
  input  logic                  dfi_init_start,
  output logic                  dfi_init_complete,
  input  logic                  dfi_ctrlupd_req,
  output logic                  dfi_ctrlupd_ack,
  output logic                  dfi_phyupd_req,
  output logic [1:0]            dfi_phyupd_type,
  input  logic                  dfi_phyupd_ack,
  input  logic                  dfi_lp_ctrl_req,
  input  logic [3:0]            dfi_lp_ctrl_wakeup,
  output logic                  dfi_lp_ctrl_ack
);

  tb_dfi_phy_model model;
  tb_ddr4_rank     rank [2];
  longint          cycle = 0;

  function automatic void build();
    if (model != null) return;
    model                   = new(cfg);
    model.train_cycles      = TrainCycles;
    model.phyupd_ack_limit  = PhyupdAckLimit;
    model.ctrlupd_ack_delay = CtrlupdAckDelay;
    model.lp_ack_delay      = LpAckDelay;
    rank[0]                 = model.rank[0];
    rank[1]                 = model.rank[1];
  endfunction

  initial begin
    build();
    if ($test$plusargs("PHYUPD")) model.phyupd_on = 1;
  end

  // ===========================================================================
  // Test interface
  // ===========================================================================

  function automatic int error_count();
    build();
    return model.error_count();
  endfunction

  function automatic int parity_error_count();
    build();
    return rank[0].parity_errors + rank[1].parity_errors;
  endfunction

  // Flips the parity of the command of this kind that follows skip others
  function automatic void corrupt_parity_next(tb_cmd_e kind, int skip = 0);
    build();
    model.corrupt_parity_next(kind, skip);
  endfunction

  // Flips the parity of the first command of this kind at or after clock t
  function automatic void corrupt_parity_from(tb_cmd_e kind, longint t);
    build();
    model.corrupt_parity_next(kind, 0, t);
  endfunction

  function automatic int extra_refresh_owed(int r);
    build();
    return rank[r].extra_owed;
  endfunction

  function automatic int owing_entries(int r);
    build();
    return rank[r].owing_entries;
  endfunction

  function automatic void enable_phyupd(int min_gap, int max_gap);
    build();
    model.phyupd_on      = 1;
    model.phyupd_min_gap = min_gap;
    model.phyupd_max_gap = max_gap;
  endfunction

  function automatic void disable_phyupd();
    build();
    model.phyupd_on = 0;
  endfunction

  // One PHY update request at the next cycle after initialization
  function automatic void request_phyupd();
    build();
    model.phyupd_single = 1;
  endfunction

  // Cycles that each update is held once acknowledged
  function automatic void set_update_hold(int phy_min, int phy_max, int ctrl_min, int ctrl_max);
    build();
    model.phyupd_hold_min  = phy_min;
    model.phyupd_hold_max  = phy_max;
    model.ctrlupd_hold_min = ctrl_min;
    model.ctrlupd_hold_max = ctrl_max;
  endfunction

  // Set while the test forces dfi_ctrlupd_ack
  function automatic void set_ctrlupd_forced(bit on);
    build();
    model.ctrlupd_forced = on;
  endfunction

  function automatic bit phyupd_idle();
    build();
    return model.phyupd_state == 0 && !model.phyupd_single;
  endfunction

  function automatic tb_line_t read_line(int r, int bg, int ba, int row, int col);
    build();
    return rank[r].read_line(bg, ba, row, col);
  endfunction

  function automatic void write_line(int r, int bg, int ba, int row, int col, tb_line_t line);
    build();
    rank[r].write_line(bg, ba, row, col, line);
  endfunction

  function automatic void inject_bit_error(int r, int bg, int ba, int row, int col, int beat,
                                           int bit_index);
    build();
    rank[r].inject_bit_error(bg, ba, row, col, beat, bit_index);
  endfunction

  function automatic int cmd_count(int r, tb_cmd_e kind);
    build();
    return rank[r].count[kind];
  endfunction

  // Smallest nCK distance of two consecutive CAS commands to bank group bg
  function automatic int cas_gap_min(int r, int bg);
    build();
    return rank[r].cas_gap_bg[bg];
  endfunction

  function automatic int cas_gap_other_bg(int r);
    build();
    return rank[r].cas_gap_other_bg;
  endfunction

  function automatic void clear_counters();
    build();
    rank[0].clear_counters();
    rank[1].clear_counters();
  endfunction

  function automatic void set_verbose(bit on);
    build();
    rank[0].verbose = on;
    rank[1].verbose = on;
  endfunction

  function automatic void report();
    build();
    for (int r = 0; r < 1 + cfg.two_ranks; r++) begin
      $display("rank %0d: ACT %0d RD %0d RDA %0d WR %0d WRA %0d PRE %0d PREA %0d REF %0d MRS %0d",
               r, rank[r].count[CmdAct], rank[r].count[CmdRd], rank[r].count[CmdRda],
               rank[r].count[CmdWr], rank[r].count[CmdWra], rank[r].count[CmdPre],
               rank[r].count[CmdPrea], rank[r].count[CmdRef], rank[r].count[CmdMrs]);
      $display("rank %0d: %0d errors, %0d parity errors", r, rank[r].errors,
               rank[r].parity_errors);
    end
    $display("PHY: %0d errors, %0d PHY updates", model.errors, model.phyupd_count);
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  tb_dfi_in_t sample;

  always_comb begin
    sample.rst_n        = rst_n;
    sample.address      = dfi_address;
    sample.bg           = dfi_bg;
    sample.ba           = dfi_ba;
    sample.act_n        = dfi_act_n;
    sample.cs_n         = dfi_cs_n;
    sample.cke          = dfi_cke;
    sample.odt          = dfi_odt;
    sample.reset_n      = dfi_reset_n;
    sample.parity_in    = dfi_parity_in;
    sample.wrdata_en    = dfi_wrdata_en;
    sample.wrdata       = dfi_wrdata;
    sample.wrdata_dbi_n = dfi_wrdata_dbi_n;
    sample.rddata_en    = dfi_rddata_en;
    sample.init_start   = dfi_init_start;
    sample.ctrlupd_req  = dfi_ctrlupd_req;
    sample.phyupd_ack   = dfi_phyupd_ack;
    sample.lp_ctrl_req  = dfi_lp_ctrl_req;
  end

  always @(posedge clk) begin
    build();
    model.set_cfg(cfg);
    model.step(sample, cycle);
    dfi_alert_n       <= model.out.alert_n;
    dfi_rddata_valid  <= model.out.rddata_valid;
    dfi_rddata        <= model.out.rddata;
    dfi_rddata_dbi_n  <= model.out.rddata_dbi_n;
    dfi_init_complete <= model.out.init_complete;
    dfi_ctrlupd_ack   <= model.out.ctrlupd_ack;
    dfi_phyupd_req    <= model.out.phyupd_req;
    dfi_phyupd_type   <= model.out.phyupd_type;
    dfi_lp_ctrl_ack   <= model.out.lp_ctrl_ack;
    cycle++;
  end

endmodule
