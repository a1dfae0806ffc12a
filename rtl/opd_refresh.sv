// =============================================================================
// opd_refresh.sv : refresh debt and ZQ timer of one rank
// =============================================================================

module opd_refresh
  import opd_pkg::*;
#(
    parameter  int unsigned Rank       = 0,
    localparam int unsigned PostponedW = 5
) (
    input logic clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Only the refresh, tREFI and ZQ fields are used here
    // verilator lint_off UNUSEDSIGNAL
    input opd_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Rank state
    input logic run_i,
    input logic pause_i,
    input logic ref_done_i,
    input logic extra_done_i,
    input logic zq_done_i,
    input logic forfeit_i,
    input logic ref_lost_i,

    // Refresh and ZQ demand
    output logic                  owed_o,
    output logic                  forced_o,
    output logic                  pull_ok_o,
    output logic                  sre_wait_o,
    output logic                  zq_due_o,
    output logic [PostponedW-1:0] postponed_o
);

  // Interval in controller cycles is tREFI / 4
  localparam int unsigned PeriodW = RefiW - 2;
  // Debt runs from -32 to +32 in 4x mode
  localparam int unsigned DebtW = 7;
  localparam int unsigned ZqCountW = IntervalW + 1;

  typedef logic signed [DebtW-1:0] debt_t;

  logic  [ PeriodW-1:0] period;
  logic  [ PeriodW-1:0] period_last_q;
  logic  [ PeriodW-1:0] period_start;
  logic  [ PeriodW-1:0] tick_count_q;
  logic                 tick;
  debt_t                limit;
  debt_t                pull_limit;
  debt_t                debt_q;
  logic                 refresh_on;
  logic                 pull_block_q;
  logic                 paid;
  debt_t                spare_q;
  logic  [ZqCountW-1:0] zq_count_q;
  logic                 zq_on;
  logic                 zq_capped;

  // ===========================================================================
  // Interval and limit by refresh mode
  // ===========================================================================

  // Mode 3 is reserved and runs as 1x, matching the tRFC choice of the timing checker.
  // Pull-in stops short of the limit by the extra REF of an SRX in 2x and 4x
  // mode. After an SRE lost to an alert those extras are sent even though the
  // device may have ignored the SRE and kept every pulled-in REF.
  always_comb begin
    unique case (cfg_i.refresh.mode)
      Ref2x: begin
        period     = PeriodW'(cfg_i.tim.refi >> 3);
        limit      = debt_t'(16);
        pull_limit = debt_t'(14);
      end
      Ref4x: begin
        period     = PeriodW'(cfg_i.tim.refi >> 4);
        limit      = debt_t'(32);
        pull_limit = debt_t'(28);
      end
      default: begin
        period     = PeriodW'(cfg_i.tim.refi >> 2);
        limit      = debt_t'(8);
        pull_limit = debt_t'(8);
      end
    endcase
  end

  // The locked fields are registered, which keeps the subtraction off the tick path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_last_q <= '0;
    end else begin
      period_last_q <= (period == '0) ? '0 : period - 1'b1;
    end
  end

  // Odd ranks start half an interval early, so the two ranks are not held at once
  assign period_start = Rank[0] ? (period >> 1) : '0;

  // ===========================================================================
  // Refresh debt
  // ===========================================================================

  assign refresh_on   = run_i && cfg_i.refresh.enable && !pause_i;
  assign tick         = (tick_count_q >= period_last_q);

  // Self-refresh clears the debt, and counting restarts after SRX. A dropped
  // SRE may have been executed by the device, which then forgets refreshes
  // pulled in before it, so that credit is forfeited and pull-in waits for
  // the next self-refresh.
  //
  // Until then the extras of each recovery SRX are paid off the debt, because
  // a device that ignored the SRE counts them as refreshes and would otherwise
  // gain two or four pulled-in REF at every further lost SRE. A device that
  // executed the SRE does not count them, so the forced limit drops to the
  // pull-in limit meanwhile.
  assign paid         = ref_done_i || (extra_done_i && pull_block_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
      debt_q       <= '0;
      pull_block_q <= 1'b0;
    end else if (!refresh_on) begin
      tick_count_q <= period_start;
      debt_q       <= '0;
      pull_block_q <= 1'b0;
    end else if (forfeit_i) begin
      tick_count_q <= tick ? '0 : tick_count_q + 1'b1;
      pull_block_q <= 1'b1;
      if (debt_q < debt_t'(0)) begin
        debt_q <= debt_t'(tick);
      end else if (tick) begin
        debt_q <= debt_q + debt_t'(1);
      end
    end else begin
      tick_count_q <= tick ? '0 : tick_count_q + 1'b1;
      unique case ({
        tick, paid
      })
        2'b10:   debt_q <= debt_q + debt_t'(1);
        2'b01:   debt_q <= debt_q - debt_t'(1);
        default: ;
      endcase
    end
  end

  assign owed_o    = (debt_q > debt_t'(0));
  assign forced_o  = (debt_q >= (pull_block_q ? pull_limit : limit));

  // SRE waits for the ticks that repay the extras, so the next forfeit finds
  // no negative debt to drop
  assign sre_wait_o = pull_block_q && (debt_q < debt_t'(0));

  // A replayed REF may have reached the device twice, so each one found by
  // an alert lowers the pull-in limit by one until self-refresh.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_q <= '0;
    end else if (!refresh_on) begin
      spare_q <= '0;
    end else if (ref_lost_i && (spare_q < limit)) begin
      spare_q <= spare_q + debt_t'(1);
    end
  end

  assign pull_ok_o = refresh_on && cfg_i.refresh.pull_in && !pull_block_q &&
                     (debt_q > spare_q - pull_limit);

  // Debt of 32 in 4x mode reads as 31
  always_comb begin
    if (!owed_o) begin
      postponed_o = '0;
    end else if (debt_q > debt_t'(2 ** PostponedW - 1)) begin
      postponed_o = '1;
    end else begin
      postponed_o = PostponedW'(debt_q);
    end
  end

  // ===========================================================================
  // ZQ timer
  // ===========================================================================

  assign zq_on     = run_i && cfg_i.pwr.zq_en;
  assign zq_due_o  = (zq_count_q != '0) && (zq_count_q >= ZqCountW'(cfg_i.pwr.zq_interval));
  // The count stops at twice the interval so that it never wraps
  assign zq_capped = (zq_count_q >= {cfg_i.pwr.zq_interval, 1'b0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zq_count_q <= '0;
    end else if (!zq_on || zq_done_i) begin
      zq_count_q <= '0;
    end else if (!zq_capped) begin
      zq_count_q <= zq_count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_debt_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (debt_q <= limit) && (debt_q >= -limit));

  a_no_refresh_ahead_of_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_done_i |-> (debt_q > -limit));

  a_no_refresh_when_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_done_i |-> refresh_on);

  a_forfeit_without_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    forfeit_i && pull_block_q |-> (debt_q >= debt_t'(0)));

  a_forced_is_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) forced_o |-> owed_o);

  a_late_is_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    zq_capped && (cfg_i.pwr.zq_interval != '0) |-> zq_due_o);
`endif
  // verilog_format: on

endmodule
