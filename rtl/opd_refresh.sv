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
    input logic sre_done_i,
    input logic ref_done_i,
    input logic extra_done_i,
    input logic zq_done_i,
    input logic forfeit_i,
    input logic ref_owed_i,
    input logic count_doubt_i,

    // Refresh and ZQ demand
    output logic                  owed_o,
    output logic                  forced_o,
    output logic                  forced_near_o,
    output logic                  pull_ok_o,
    output logic                  pad_ok_o,
    output logic                  room_o,
    output logic                  sre_wait_o,
    output logic                  zq_due_o,
    output logic                  zq_near_o,
    output logic                  tick_o,
    output logic [    ReachW-1:0] pull_reach_o,
    output logic                  overrun_o,
    output logic [PostponedW-1:0] postponed_o
);

  // Interval in controller cycles is tREFI / 4
  localparam int unsigned PeriodW = RefiW - 2;
  // Debt runs from -32 to +32 in 4x mode, and the spare count to 63
  localparam int unsigned DebtW = 8;
  localparam int unsigned ZqCountW = IntervalW + 1;
  localparam int unsigned LeadW = TimW - 1;
  // Phase rounding of tRCD and the CAS pick of a row just opened
  localparam logic [LeadW-1:0] LeadMargin = LeadW'(4);

  typedef logic signed [DebtW-1:0] debt_t;

  logic  [ PeriodW-1:0] period;
  logic  [ PeriodW-1:0] period_q;
  logic  [ PeriodW-1:0] period_last_q;
  logic  [ PeriodW-1:0] period_start;
  logic  [ PeriodW-1:0] tick_count_q;
  logic                 tick;
  debt_t                limit;
  debt_t                pull_limit;
  debt_t                limit_q;
  debt_t                pull_limit_q;
  debt_t                spare_max_q;
  debt_t                debt_q;
  debt_t                over_q;
  debt_t                block_floor_q;
  logic                 overrun;
  logic                 debt_over;
  logic                 overrun_q;
  logic                 refresh_run;
  logic                 refresh_on;
  logic                 pause_q;
  logic  [ PeriodW-1:0] tick_count_d;
  debt_t                debt_d;
  logic  [ PeriodW-1:0] entry_count_q;
  debt_t                entry_debt_q;
  debt_t                entry_debt;
  logic  [ PeriodW-1:0] lag_q;
  logic  [ PeriodW-1:0] lag_count_q;
  logic                 lag_open_q;
  logic                 lag_wrap;
  debt_t                lost_ticks_q;
  debt_t                spare_q;
  debt_t                spare_d;
  debt_t                spare_max;
  logic                 spare_over;
  debt_t                ahead_floor;
  debt_t                owed_floor;
  debt_t                sre_floor;
  logic                 sre_block;
  logic  [ZqCountW-1:0] zq_count_q;
  logic                 zq_on;
  logic                 zq_capped;
  logic  [  ReachW-1:0] ahead_q;
  logic  [  ReachW-1:0] ahead_d;
  logic  [  ReachW-1:0] entry_ahead_q;
  logic  [  ReachW-1:0] entry_ahead;
  logic  [ PeriodW-1:0] tick_left;
  logic  [   LeadW-1:0] lead_q;

  // ===========================================================================
  // Interval and limit by refresh mode
  // ===========================================================================

  // Mode 3 is reserved and runs as 1x, matching the tRFC choice of the timing checker.
  // Pull-in stops short of the limit by the extra REF of an SRX in 2x and 4x
  // mode, which a device that does not owe them counts as pulled in.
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

  // The locked fields are registered, which keeps the subtraction off the tick
  // path and the mode decode off the floors below
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q      <= '0;
      period_last_q <= '0;
      limit_q       <= debt_t'(8);
      pull_limit_q  <= debt_t'(8);
      spare_max_q   <= debt_t'(15);
      over_q        <= debt_t'(9);
      block_floor_q <= debt_t'(7);
    end else begin
      period_q      <= period;
      period_last_q <= (period == '0) ? '0 : period - 1'b1;
      limit_q       <= limit;
      pull_limit_q  <= pull_limit;
      spare_max_q   <= debt_t'(2) * limit - debt_t'(1);
      over_q        <= limit + debt_t'(1);
      block_floor_q <= limit - debt_t'(1);
    end
  end

  // Cycles from an ACT to the last CAS ahead of a hold, in controller cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '1;
    end else begin
      lead_q <= LeadW'(cfg_i.tim.rcd >> 2) + LeadMargin;
    end
  end

  // Odd ranks start half an interval early, so the two ranks are not held at once
  assign period_start = Rank[0] ? (period >> 1) : '0;

  // ===========================================================================
  // Refresh debt
  // ===========================================================================

  assign refresh_run  = run_i && cfg_i.refresh.enable;
  assign refresh_on   = refresh_run && !pause_i;
  assign tick         = (tick_count_q >= period_last_q);
  assign tick_o       = refresh_on && tick;

  always_comb begin
    tick_count_d = tick ? '0 : tick_count_q + 1'b1;
    debt_d       = debt_q;
    unique case ({
      tick, ref_done_i
    })
      2'b10:   debt_d = debt_q + debt_t'(1);
      2'b01:   debt_d = debt_q - debt_t'(1);
      default: ;
    endcase

    // A lost REF is not replayed, so it is owed again
    if (ref_owed_i) begin
      debt_d = debt_d + debt_t'(1);
    end
  end

  // A tick or a lost REF that takes the debt past the limit leaves the
  // device one REF past the postpone limit. The controller then stops, and
  // the debt holds at the limit plus one so that later ticks cannot wrap it.
  // An uncertain REF past a spare count of 2L - 1 stops it as well, because
  // no REF schedule then keeps every device within both limits.
  assign debt_over = refresh_on && (debt_d > limit_q);
  assign overrun   = debt_over || (refresh_on && spare_over);

  // The device stops its interval count at SRE and resumes it at SRX, and
  // keeps both its postponed and its pulled-in refreshes. The controller
  // counts on until the SRE has settled, so at that point it returns to the
  // count and debt of the SRE grant and holds them until SRX.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_count_q <= '0;
      entry_debt_q  <= '0;
      entry_ahead_q <= '0;
    end else if (sre_done_i) begin
      entry_count_q <= tick_count_d;
      entry_debt_q  <= debt_d;
      entry_ahead_q <= ahead_d;
    end
  end

  assign entry_debt  = (pause_i && !pause_q) ? entry_debt_q : debt_q;
  assign entry_ahead = (pause_i && !pause_q) ? entry_ahead_q : ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
      debt_q       <= '0;
      pause_q      <= 1'b0;
    end else if (!refresh_run) begin
      tick_count_q <= period_start;
      debt_q       <= '0;
      pause_q      <= 1'b0;
    end else begin
      pause_q <= pause_i;
      if (pause_i) begin
        if (!pause_q) begin
          tick_count_q <= entry_count_q;
        end
        debt_q <= entry_debt;
      end else begin
        tick_count_q <= tick_count_d;
        debt_q       <= debt_over ? over_q : debt_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q <= 1'b0;
    end else begin
      overrun_q <= overrun;
    end
  end

  assign overrun_o = overrun_q;

  // ===========================================================================
  // Cycles until pulled-in credit is used
  // ===========================================================================

  // The credit of a REF that takes the debt to -k is used at the k-th tick
  // from now. The intervals beyond the first are kept as a sum that moves by
  // one interval with each step of the debt, which avoids a multiplier.
  always_comb begin
    ahead_d = ahead_q;
    if (tick && !ref_done_i) begin
      ahead_d = ahead_d - ReachW'(period_q);
    end else if (ref_done_i && !tick) begin
      ahead_d = ahead_d + ReachW'(period_q);
    end
    if (ref_owed_i) begin
      ahead_d = ahead_d - ReachW'(period_q);
    end
    if (debt_d >= debt_t'(0)) begin
      ahead_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else if (!refresh_run) begin
      ahead_q <= '0;
    end else if (pause_i) begin
      ahead_q <= entry_ahead;
    end else begin
      ahead_q <= ahead_d;
    end
  end

  // A REF at positive debt only pays it off and takes no credit
  assign tick_left    = tick ? '0 : period_last_q - tick_count_q;
  assign pull_reach_o = (debt_q > debt_t'(0)) ? '0 : ReachW'(tick_left) + ahead_q;

  // ===========================================================================
  // Refreshes the device may have ahead of the debt
  // ===========================================================================

  // The debt is the lower bound of what the device has seen. The spare count
  // bounds how far ahead of it the device can be, and only reset lowers it.
  // A lost REF may have been executed, and the debt owes it again. A device
  // that executed a lost SRE missed the intervals of its window. An extra REF
  // is a pulled-in REF to a device that does not owe it.
  assign spare_max = spare_max_q;

  // A device that executed a lost SRE resumes its interval count later than
  // the ticks by the cycles of the window, and these lags add up over lost
  // SREs. The window cycles are therefore counted on from the lag left by
  // earlier lost SREs. Each interval that the sum reaches into is a tick the
  // device may not have seen yet, so a part interval counts as a whole one.
  // Ticks inside each window alone would miss a sum of windows that held no
  // tick. The count stops at 2L, which takes any spare count past 2L - 1.
  assign lag_wrap = (lag_count_q >= period_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_q        <= '0;
      lag_count_q  <= '0;
      lag_open_q   <= 1'b0;
      lost_ticks_q <= '0;
    end else if (!refresh_run) begin
      lag_q        <= '0;
      lag_count_q  <= '0;
      lag_open_q   <= 1'b0;
      lost_ticks_q <= '0;
    end else if (sre_done_i) begin
      lag_count_q  <= lag_q;
      lag_open_q   <= 1'b1;
      lost_ticks_q <= '0;
    end else if (forfeit_i) begin
      lag_q      <= lag_count_q;
      lag_open_q <= 1'b0;
    end else if (pause_i) begin
      lag_open_q <= 1'b0;
    end else if (lag_open_q) begin
      lag_count_q <= lag_wrap ? '0 : lag_count_q + 1'b1;
      if ((lag_count_q == '0) && (lost_ticks_q <= spare_max)) begin
        lost_ticks_q <= lost_ticks_q + debt_t'(1);
      end
    end
  end

  always_comb begin
    spare_d = spare_q;
    if (forfeit_i) begin
      spare_d = spare_q + lost_ticks_q;
    end
    if (ref_owed_i) begin
      spare_d = spare_d + debt_t'(1);
    end
    if (extra_done_i) begin
      spare_d = spare_d + debt_t'(1);
    end
    spare_over = (spare_d > spare_max);
    if (spare_over) begin
      spare_d = spare_max;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_q <= '0;
    end else if (!refresh_run) begin
      spare_q <= '0;
    end else if (!pause_i) begin
      spare_q <= spare_d;
    end
  end

  // ===========================================================================
  // Refresh demand
  // ===========================================================================

  // A device that executed every lost REF is no more than the postpone limit
  // ahead while the debt stays at or above the spare count minus that limit
  assign ahead_floor = spare_q - limit_q;

  // With the count in doubt, an SRX loads the extras, which need room. SRE
  // therefore waits until the device is no more than the pull-in limit ahead,
  // which is met with debt above zero once the spare count passes it. SRE is
  // withheld when that floor reaches L - 1, where a lost SRE with the extras
  // of its recovery and a tick of its window could take the spare count past
  // 2L - 1. Without doubt the floor is the spare count minus L, which the
  // room rule keeps anyway.
  assign sre_floor   = spare_q - (count_doubt_i ? pull_limit_q : limit_q);
  assign sre_block   = (sre_floor >= block_floor_q);
  assign sre_wait_o  = sre_block || (debt_q < sre_floor);

  // A REF waits at the higher floor that applies, so the rank reaches the
  // floor of SRE without owing a refresh
  always_comb begin
    owed_floor = sre_block ? pull_limit_q - debt_t'(1) : sre_floor;
    if (ahead_floor > owed_floor) begin
      owed_floor = ahead_floor;
    end
    if (owed_floor < debt_t'(0)) begin
      owed_floor = '0;
    end else if (owed_floor >= limit_q) begin
      owed_floor = limit_q - debt_t'(1);
    end
  end

  assign owed_o    = (debt_q > owed_floor);
  assign room_o    = (debt_q > ahead_floor);
  assign forced_o  = (debt_q >= limit_q);
  assign pad_ok_o  = refresh_on && (debt_q > spare_q - pull_limit_q);
  assign pull_ok_o = pad_ok_o && cfg_i.refresh.pull_in;

  // The tick that takes the debt to the limit is known ahead, so new rows
  // are stopped early enough for their CAS to issue before the hold. A REF
  // in the meantime only lifts the fence early.
  always_comb begin
    forced_near_o = refresh_on && forced_o;
    if ((debt_q == block_floor_q) && (tick_left < PeriodW'(lead_q))) begin
      forced_near_o = refresh_on;
    end
  end

  // Debt of 32 in 4x mode reads as 31
  always_comb begin
    if (debt_q <= debt_t'(0)) begin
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

  // A ZQCS slot is known ahead in the same way
  always_comb begin
    zq_near_o = 1'b0;
    if (zq_on && (cfg_i.pwr.zq_interval != '0)) begin
      zq_near_o = (zq_count_q + ZqCountW'(lead_q)) >= ZqCountW'(cfg_i.pwr.zq_interval);
    end
  end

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
  // Pull-in stops at minus the pull-in limit, and only an overrun passes the limit
  a_debt_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (debt_q <= over_q) && (debt_q >= -pull_limit_q));

  a_debt_past_limit_on_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (debt_q > limit_q) && ($past(debt_q) <= limit_q) |-> overrun_q);

  a_spare_over_stops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refresh_on && spare_over |=> overrun_q);

  a_overrun_past_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) debt_over |=> (debt_q == over_q));

  // A REF that is not owed is a pull-in or makes the count whole
  a_no_refresh_ahead_of_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_done_i && !owed_o |-> (debt_q > spare_q - pull_limit_q));

  a_no_refresh_when_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_done_i |-> refresh_on);

  a_spare_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (spare_q >= debt_t'(0)) && (spare_q <= spare_max));

  a_no_refresh_past_spare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_done_i |-> (debt_q > spare_q - limit_q));

  a_self_refresh_holds_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(refresh_run && pause_i && pause_q)
    |-> $stable(debt_q) && $stable(spare_q) && $stable(tick_count_q));

  // A lost SRE comes alone, which keeps the spare count within its width
  a_lost_sre_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) forfeit_i |-> !ref_owed_i && !extra_done_i);

  a_lag_within_interval :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refresh_run |-> (lag_q <= period_last_q) && (lag_count_q <= period_last_q));

  a_lost_sre_keeps_debt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refresh_on && forfeit_i && !tick && !ref_done_i && !ref_owed_i |=> (debt_q == $past(debt_q)));

  a_ahead_is_debt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ahead_q == ((debt_q < debt_t'(0)) ? ReachW'(-debt_q) * ReachW'(period_q) : '0));

  a_forced_is_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) forced_o |-> owed_o);

  a_forced_is_near :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refresh_on && forced_o |-> forced_near_o);

  // Only a lost REF or the debt of an SRE grant forces a REF without a fence
  a_forced_after_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(forced_o) && $past(refresh_on) && !$past(ref_owed_i) |-> $past(forced_near_o));

  a_zq_due_is_near :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    zq_due_o && zq_on && (cfg_i.pwr.zq_interval != '0) |-> zq_near_o);

  a_late_is_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    zq_capped && (cfg_i.pwr.zq_interval != '0) |-> zq_due_o);
`endif
  // verilog_format: on

endmodule
