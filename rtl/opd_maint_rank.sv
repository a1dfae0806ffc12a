// =============================================================================
// opd_maint_rank.sv : refresh, ZQ and power state of one rank
// =============================================================================

module opd_maint_rank
  import opd_pkg::*;
(
    input logic clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Only the power fields and the alert window are used here
    // verilator lint_off UNUSEDSIGNAL
    input opd_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Rank activity
    input logic enable_i,
    input logic rank_pending_i,
    input logic urgent_pending_i,
    input logic mrs_hold_i,
    input logic mr3_write_i,
    input logic lp_clear_i,
    input logic flush_i,

    // Alert recovery
    input logic lost_mark_i,
    input logic replay_busy_i,

    // Refresh and ZQ demand
    input logic owed_i,
    input logic forced_i,
    input logic forced_near_i,
    input logic pull_ok_i,
    input logic pad_ok_i,
    input logic room_i,
    input logic sre_wait_i,
    input logic zq_due_i,
    input logic zq_near_i,
    input logic tick_i,
    input logic [ReachW-1:0] pull_reach_i,

    // Maintenance slot
    output opd_mc_e cmd_o,
    input  logic    gnt_i,
    output logic    hold_o,
    output logic    fence_o,

    // State
    output logic sleep_o,
    output logic self_refresh_o,
    output logic settled_o,
    output logic sre_done_o,
    output logic ref_done_o,
    output logic extra_done_o,
    output logic zq_done_o,
    output logic forfeit_o,
    output logic ref_owed_o,
    output logic count_doubt_o
);

  localparam int unsigned IdleW = 16;
  localparam int unsigned ExtraW = 3;
  // A short gap in a stream must not close its rows for a pull-in refresh
  localparam logic [IdleW-1:0] PullInIdle = IdleW'(8);

  typedef enum logic [3:0] {
    RankAwake,
    RankHold,
    RankPrea,
    RankClosed,
    RankRef,
    RankZq,
    RankPde,
    RankDown,
    RankPdx,
    RankSre,
    RankSelf,
    RankSrx,
    RankExit,
    RankLost
  } rank_state_e;

  typedef enum logic [1:0] {
    JobRefresh,
    JobPowerDown,
    JobSelfRefresh
  } job_e;

  rank_state_e              state_q;
  rank_state_e              state_d;
  rank_state_e              closed_next;
  job_e                     job_q;
  job_e                     job_d;
  logic                     refreshed_q;
  logic        [ IdleW-1:0] idle_q;
  logic                     quiet;
  logic                     ref_now;
  logic                     pull_in;
  logic                     pd_want;
  logic                     sr_ready;
  logic                     sr_want;
  logic                     sr_pad;
  logic                     pad_needed;
  logic                     zq_slot;
  logic                     zq_want;
  logic                     pd_wake;
  logic                     sr_wake;
  logic        [       7:0] sre_window_q;
  logic                     sre_settled;
  logic                     self_counted;
  logic                     stay;
  logic                     ref_lost;
  logic                     ref_extra_q;
  logic        [ExtraW-1:0] extra_q;
  logic                     extra_ready;
  logic        [  ReachW:0] credit_idle;
  logic                     credit_room_q;

  // ===========================================================================
  // Idle time and entry conditions
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
    end else if (!enable_i || rank_pending_i) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // Pulled-in credit used before self-refresh is due. The flag is a cycle
  // late and only ever withholds a pull-in, because the idle time at which
  // the credit is used rises only with a REF grant or in self-refresh, and
  // the flag is cleared after both.
  assign credit_idle = (ReachW + 1)'(idle_q) + (ReachW + 1)'(pull_reach_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_room_q <= 1'b0;
    end else begin
      credit_room_q <= !ref_done_o && !self_refresh_o &&
          ((pull_reach_i == '0) || (credit_idle < (ReachW + 1)'(cfg_i.pwr.sr_idle)));
    end
  end

  assign quiet = !rank_pending_i && !urgent_pending_i && !mrs_hold_i;

  // A pending DFI update takes every owed REF first, busy or not
  assign ref_now = owed_i && (quiet || flush_i);
  assign pull_in = quiet && pull_ok_i && (idle_q >= PullInIdle) &&
      (credit_room_q || !cfg_i.pwr.sr_en);
  assign pd_want = quiet && cfg_i.pwr.pd_en && (idle_q >= cfg_i.pwr.pd_idle);
  assign sr_ready = quiet && cfg_i.pwr.sr_en && (idle_q >= cfg_i.pwr.sr_idle) && !sre_wait_i &&
      (extra_q == '0);
  assign sr_want = sr_ready && !pad_needed;
  assign sr_pad = sr_ready && pad_needed && pad_ok_i;

  // A busy rank calibrates right after a refresh, in the same hold. Urgent
  // work can postpone that refresh for the whole postpone limit, so while
  // urgent work is queued a due ZQCS takes a hold of its own.
  assign zq_slot = zq_due_i && urgent_pending_i;
  assign zq_want = zq_due_i && (refreshed_q || quiet || zq_slot);

  assign pd_wake = rank_pending_i || mrs_hold_i || !cfg_i.pwr.pd_en || owed_i || sr_want || sr_pad ||
      extra_ready;
  assign sr_wake = rank_pending_i || mrs_hold_i || !cfg_i.pwr.sr_en;

  // ===========================================================================
  // Refresh count for self-refresh exit
  // ===========================================================================

  logic [       1:0] ref_count_q;
  logic              ref_doubt_q;
  logic [ExtraW-1:0] extra_at_exit;
  logic              ref_gnt;
  logic              srx_gnt;
  logic              lost_wake;

  // A rank that entered self-refresh after an odd count of REF2x, or a count
  // of REF4x that is not a multiple of four, needs two or four extra REF
  // right after SRX. SRE therefore waits for a whole count, and the extras
  // are sent only when a replayed REF has left the count in doubt.
  assign ref_gnt   = gnt_i && (state_q inside {RankRef, RankExit});
  assign srx_gnt   = gnt_i && (state_q == RankSrx);

  // Recovery wakes a rank whose SRE was lost with an SRX of its own. A device
  // that executed that SRE restarts its count and one that ignored it does
  // not, so a count in doubt stays in doubt until a settled self-refresh.
  assign lost_wake = (state_q == RankLost) && !replay_busy_i;

  // A replayed REF reaches the device once or twice, so its count is then
  // known only to within one. Such a rank gets the extras at each SRX
  // whatever the count. Extras that the device does not owe count as pulled in, and
  // pull-in leaves room for them.
  // SRE waits for a whole count, so without doubt only the doubt term loads extras
  always_comb begin
    extra_at_exit = '0;
    if (cfg_i.refresh.enable) begin
      unique case (cfg_i.refresh.mode)
        Ref2x:   extra_at_exit = (ref_count_q[0] || ref_doubt_q) ? ExtraW'(2) : '0;
        Ref4x:   extra_at_exit = ((ref_count_q != '0) || ref_doubt_q) ? ExtraW'(4) : '0;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_doubt_q <= 1'b0;
    end else if (srx_gnt) begin
      ref_doubt_q <= 1'b0;
    end else if (ref_lost) begin
      ref_doubt_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
      extra_q     <= '0;
    end else if (srx_gnt || lost_wake) begin
      ref_count_q <= '0;
      extra_q     <= extra_at_exit;
    end else if (mr3_write_i) begin
      // The device restarts its count at an MRS to MR3, which holds the rank
      ref_count_q <= '0;
    end else if (ref_gnt) begin
      ref_count_q <= ref_count_q + 1'b1;
      if (state_q == RankExit) begin
        extra_q <= extra_q - 1'b1;
      end
    end else if (ref_lost && ref_extra_q) begin
      extra_q <= extra_q + 1'b1;
    end
  end

  // The device also needs a REF between SRX and the next SRE. A lost REF
  // may not have reached it, so the rank takes another.
  logic ref_since_srx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_since_srx_q <= 1'b1;
    end else if (srx_gnt || lost_wake || ref_lost) begin
      ref_since_srx_q <= 1'b0;
    end else if (ref_gnt) begin
      ref_since_srx_q <= 1'b1;
    end
  end

  always_comb begin
    pad_needed = 1'b0;
    if (cfg_i.refresh.enable) begin
      pad_needed = !ref_since_srx_q;
      if (!ref_doubt_q) begin
        unique case (cfg_i.refresh.mode)
          Ref2x:   pad_needed = pad_needed || ref_count_q[0];
          Ref4x:   pad_needed = pad_needed || (ref_count_q != '0);
          default: ;
        endcase
      end
    end
  end

  assign count_doubt_o = ref_doubt_q;

  // An extra obeys the pull-in room of a regular REF, because a device that
  // does not owe it counts it as pulled in. Only a lost extra, offered again,
  // can find no room, and it then waits for a tick.
  assign extra_ready   = (extra_q != '0) && room_i;

  // ===========================================================================
  // Self-refresh entry inside the replay window
  // ===========================================================================

  // An SRE counts only once an alert can no longer mark it lost, so the
  // count runs one cycle past the window.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sre_window_q <= '0;
    end else if ((state_q == RankSre) && gnt_i) begin
      sre_window_q <= cfg_i.feat.alert_window + 8'd1;
    end else if (sre_window_q != '0) begin
      sre_window_q <= sre_window_q - 1'b1;
    end
  end

  assign sre_settled = (sre_window_q == '0);

  // ===========================================================================
  // REF inside the replay window
  // ===========================================================================

  // Recovery does not replay a lost REF, and the device may or may not have
  // executed it. A regular REF is owed again in the debt of opd_refresh, whose
  // spare count rises by one for the copy the device may hold. A lost extra
  // is offered again, and its spare count was raised at its grant.
  logic [7:0] ref_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_window_q <= '0;
      ref_extra_q  <= 1'b0;
    end else if (gnt_i && (state_q inside {RankRef, RankExit})) begin
      ref_window_q <= cfg_i.feat.alert_window + 8'd1;
      ref_extra_q  <= (state_q == RankExit);
    end else if (ref_window_q != '0) begin
      ref_window_q <= ref_window_q - 1'b1;
    end
  end

  assign ref_lost   = lost_mark_i && (ref_window_q != '0);
  assign ref_owed_o = ref_lost && !ref_extra_q;

  // ===========================================================================
  // Next step with every bank closed
  // ===========================================================================

  // Self-refresh entry comes after every owed refresh and skips pull-in,
  // which would only delay it by a tRFC per REF. Only the REF that make the
  // count whole, or the first after SRX, are pulled in ahead of it. Another
  // sequence is released once self-refresh is due, and RankAwake starts it,
  // so a pull-in begun before sr_idle stops there.
  always_comb begin
    if (extra_ready) begin
      closed_next = RankExit;
    end else if (forced_i || ref_now) begin
      closed_next = RankRef;
    end else if (zq_want) begin
      closed_next = RankZq;
    end else if ((job_q != JobSelfRefresh) && (sr_want || sr_pad)) begin
      closed_next = RankAwake;
    end else if ((job_q == JobSelfRefresh) && sr_pad) begin
      closed_next = RankRef;
    end else if ((job_q == JobSelfRefresh) && sr_want) begin
      closed_next = RankSre;
    end else if ((job_q != JobSelfRefresh) && pull_in) begin
      closed_next = RankRef;
    end else if ((job_q == JobPowerDown) && pd_want) begin
      closed_next = RankPde;
    end else begin
      closed_next = RankAwake;
    end
  end

  // ===========================================================================
  // State machine
  // ===========================================================================

  always_comb begin
    state_d = state_q;
    job_d   = job_q;

    unique case (state_q)
      RankAwake: begin
        if (!enable_i) begin
          state_d = RankAwake;
        end else if (forced_i || extra_ready) begin
          state_d = RankHold;
          job_d   = JobRefresh;
        end else if (ref_now || (quiet && zq_due_i) || zq_slot) begin
          state_d = RankHold;
          job_d   = JobRefresh;
        end else if (sr_want || sr_pad) begin
          state_d = RankHold;
          job_d   = JobSelfRefresh;
        end else if (pd_want) begin
          state_d = RankHold;
          job_d   = JobPowerDown;
        end else if (pull_in) begin
          state_d = RankHold;
          job_d   = JobRefresh;
        end
      end

      // The hold goes up a cycle ahead of PREA, because the scheduler takes the
      // hold from a register and must see it before the first command
      RankHold: state_d = (closed_next == RankAwake) ? RankAwake : RankPrea;

      // PREA is dropped when the reason for the hold is gone before its grant
      RankPrea: begin
        if (gnt_i) begin
          state_d = RankClosed;
        end else if (closed_next == RankAwake) begin
          state_d = RankAwake;
        end
      end

      // One cycle to see the debt and ZQ timer after the last grant
      RankClosed: state_d = closed_next;

      RankRef, RankZq, RankExit: begin
        state_d = gnt_i ? RankClosed : closed_next;
      end

      RankPde: begin
        state_d = gnt_i ? RankDown : closed_next;
      end

      RankSre: begin
        state_d = gnt_i ? RankSelf : closed_next;
      end

      RankDown: begin
        if (pd_wake) begin
          state_d = RankPdx;
          if (sr_want || sr_pad) begin
            job_d = JobSelfRefresh;
          end
        end
      end

      RankPdx: begin
        if (gnt_i) begin
          state_d = RankClosed;
        end
      end

      // A lost SRE is left to recovery, which wakes the rank with SRX
      RankSelf: begin
        if (lost_mark_i && !sre_settled) begin
          state_d = RankLost;
        end else if (sr_wake && sre_settled) begin
          state_d = RankSrx;
        end
      end

      RankLost: begin
        if (!replay_busy_i) begin
          state_d = RankClosed;
          job_d   = JobRefresh;
        end
      end

      RankSrx: begin
        if (gnt_i) begin
          state_d = RankClosed;
          job_d   = JobRefresh;
        end
      end

      default: state_d = RankAwake;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= RankAwake;
      job_q       <= JobRefresh;
      refreshed_q <= 1'b0;
    end else begin
      state_q <= state_d;
      job_q   <= job_d;
      if (state_d == RankAwake) begin
        refreshed_q <= 1'b0;
      end else if (ref_done_o) begin
        refreshed_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // The slot registers the offer and the grant comes a cycle later. A state
  // offers only while it stays put without a grant, so a granted command is
  // always the command of the current state. A REF waits out the cycle of a
  // lost mark, whose spare count would otherwise come too late for it.
  always_comb begin
    unique case (state_q)
      RankPrea: stay = (closed_next != RankAwake);
      RankRef, RankZq, RankExit, RankPde, RankSre: stay = (closed_next == state_q);
      default: stay = 1'b1;
    endcase
  end

  // An interval tick raises the debt in the next cycle, when the SRE of this
  // cycle could be granted. SRE therefore skips the cycle of a tick, and the
  // sequence turns back to REF once the debt shows. SRE also waits until the
  // last REF is out of the alert window, so one alert cannot lose both, and
  // the floor of SRE already holds every replayed REF.
  always_comb begin
    unique case (state_q)
      RankPrea: cmd_o = McPrea;
      RankRef:  cmd_o = ref_lost ? McNone : McRef;
      RankExit: cmd_o = ref_lost ? McNone : McRef;
      RankZq:   cmd_o = McZqcs;
      RankPde:  cmd_o = McPde;
      RankPdx:  cmd_o = McPdx;
      RankSre:  cmd_o = (owed_i || sre_wait_i || tick_i || (ref_window_q != '0)) ? McNone : McSre;
      RankSrx:  cmd_o = lp_clear_i ? McSrx : McNone;
      default:  cmd_o = McNone;
    endcase
    if (!stay) begin
      cmd_o = McNone;
    end
  end

  assign hold_o         = (state_q != RankAwake);
  assign self_counted   = (state_q == RankSelf) && sre_settled;
  assign sleep_o        = (state_q inside {RankDown, RankPdx, RankSrx}) || self_counted;
  assign self_refresh_o = (state_q == RankSrx) || self_counted;
  assign settled_o      = self_counted;
  assign sre_done_o     = gnt_i && (state_q == RankSre);
  assign ref_done_o     = gnt_i && (state_q == RankRef);
  assign extra_done_o   = gnt_i && (state_q == RankExit);
  assign zq_done_o      = gnt_i && (state_q == RankZq);
  assign forfeit_o      = lost_wake;

  // A forced REF, or a ZQCS slot while urgent work waits, holds the rank
  // whatever it has queued. The scheduler opens no row in the rank from a
  // few cycles ahead, because a row opened then would be closed by the PREA
  // before its CAS.
  assign fence_o        = enable_i && (forced_near_i || (zq_near_i && urgent_pending_i));

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {RankAwake, RankHold, RankPrea, RankClosed, RankRef, RankZq, RankPde,
                    RankDown, RankPdx, RankSre, RankSelf, RankSrx, RankExit, RankLost});

  rank_state_e a_state_q;
  logic        a_offered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_state_q   <= RankAwake;
      a_offered_q <= 1'b0;
    end else begin
      a_state_q   <= state_q;
      a_offered_q <= (cmd_o != McNone);
    end
  end

  // The grant takes the offer of the cycle before, made in the same state
  a_gnt_with_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_i |-> a_offered_q && (state_q == a_state_q));

  a_offer_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cmd_o != McNone) && !gnt_i |=> (state_q == a_state_q));

  a_offer_under_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cmd_o != McNone) |-> hold_o);

  a_offer_after_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cmd_o != McNone) |-> $past(hold_o));

  a_forced_hold_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == RankAwake) && enable_i && forced_i |-> fence_o);

  a_zq_slot_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == RankAwake) && enable_i && zq_slot && cfg_i.pwr.zq_en |-> fence_o);

  a_sleep_under_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sleep_o |-> hold_o);

  a_idle_when_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i |-> (state_q == RankAwake));

  a_sre_not_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cmd_o == McSre) |-> !owed_i);

  a_sre_granted_not_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_i && (state_q == RankSre) |-> !owed_i && !sre_wait_i);

  a_sre_at_whole_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cmd_o == McSre) |-> !pad_needed);

  // Only a lost extra, which puts the count in doubt, leaves one owed outside the sequence
  a_extra_after_srx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (extra_q != '0) && !ref_doubt_q |-> (state_q inside {RankClosed, RankExit}));

  a_mr3_write_restarts_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mr3_write_i && !srx_gnt && !lost_wake |=> (ref_count_q == '0));

  a_mr3_write_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mr3_write_i |-> !ref_gnt);

  a_srx_after_dfi_wake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cmd_o == McSrx) |-> lp_clear_i);

  a_srx_after_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cmd_o == McSrx) |-> sre_settled);

  a_lost_only_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == RankSelf) && (state_d == RankLost) |-> (sre_window_q != '0));

  // ref_lost is a flag, so a second REF inside the window would go
  // uncounted. This holds while tRFC is longer than ALERT.window + 1 cycles,
  // as with the window of the formula at the listed speed bins.
  a_one_ref_per_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_i && (state_q inside {RankRef, RankExit}) |-> (ref_window_q == '0));

  a_forced_not_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    forced_i && (state_q inside {RankHold, RankPrea, RankClosed, RankRef})
    |=> (state_q inside {RankPrea, RankClosed, RankRef, RankExit}));

  // A write to PWR can overtake a pull-in already offered
  a_pull_in_used_before_sre :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_done_o && (job_q != JobSelfRefresh) && (pull_reach_i != '0) && cfg_i.pwr.sr_en &&
    $stable(cfg_i.pwr) && $past($stable(cfg_i.pwr))
    |-> (credit_idle < (ReachW + 1)'(cfg_i.pwr.sr_idle)));
`endif
  // verilog_format: on

endmodule
