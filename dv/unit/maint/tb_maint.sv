// =============================================================================
// tb_maint.sv : opd_maint against a device with uncertain counts
// =============================================================================

module tb_maint;
  import opd_pkg::*;

  localparam int unsigned RefSpacing = 70;
  localparam int unsigned AlertWindow = 12;

  logic                          clk;
  logic                          rst_n = 1'b0;
  opd_cfg_t                      cfg;
  logic                          init_done = 1'b0;
  logic      [MaxRanks-1:0]      rank_pending;
  logic                          lost_mark;
  logic                          replay_busy;
  opd_mcmd_t                     mnt_req;
  logic      [MaxRanks-1:0]      mnt_hold;
  logic                          mnt_gnt;
  logic      [MaxRanks-1:0]      rank_sleep;
  logic      [MaxRanks-1:0]      rank_self_refresh;
  logic      [MaxRanks-1:0][4:0] ref_postponed;
  logic                          ref_overrun;
  logic                          lp_req;
  logic                          lp_ack;
  logic      [         3:0]      lp_wakeup;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  opd_maint u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .init_done_i         (init_done),
      .rank_pending_i      (rank_pending),
      .urgent_pending_i    (1'b0),
      .mrs_hold_i          ('0),
      .ref_flush_i         (1'b0),
      .ref_clear_o         (),
      .lost_mark_i         (lost_mark),
      .replay_busy_i       (replay_busy),
      .mrs_req_i           ('0),
      .mrs_gnt_i           (1'b0),
      .mnt_req_o           (mnt_req),
      .mnt_hold_o          (mnt_hold),
      .act_fence_o         (),
      .mnt_gnt_i           (mnt_gnt),
      .rank_sleep_o        (rank_sleep),
      .rank_self_refresh_o (rank_self_refresh),
      .ref_postponed_o     (ref_postponed),
      .ref_overrun_o       (ref_overrun),
      .dfi_lp_ctrl_req_o   (lp_req),
      .dfi_lp_ctrl_wakeup_o(lp_wakeup),
      .dfi_lp_ctrl_ack_i   (lp_ack)
  );

  // ===========================================================================
  // Settings
  // ===========================================================================

  int mode;
  int seed;
  int cycles;
  int refi;
  int interval;
  int limit;
  int budget;
  int ref_alert_odds;
  int sre_alert_tenths;
  int recovery;
  int reset_odds;
  bit budget_run;
  bit storm_run;
  bit resets_on;
  bit all_executed;
  int errors;

  initial begin
    if (!$value$plusargs("mode=%d", mode)) mode = 2;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 1_000_000;
    if (!$value$plusargs("refi=%d", refi)) refi = 12480;
    if (!$value$plusargs("ref_alert=%d", ref_alert_odds)) ref_alert_odds = 40;
    if (!$value$plusargs("sre_alert=%d", sre_alert_tenths)) sre_alert_tenths = 3;
    if (!$value$plusargs("recovery=%d", recovery)) recovery = 60;
    if (!$value$plusargs("reset_odds=%d", reset_odds)) reset_odds = 400_000;
    void'($urandom(seed));
    limit                 = 8 * mode;
    budget                = 2 * limit - 1;
    interval              = refi / 4 / mode;
    budget_run            = $test$plusargs("budget");
    storm_run             = $test$plusargs("overrun_ok");
    resets_on             = !budget_run && !storm_run;
    all_executed          = $test$plusargs("all_executed");
    cfg                   = '0;
    cfg.refresh.enable    = 1'b1;
    cfg.refresh.mode      = (mode == 1) ? Ref1x : (mode == 2) ? Ref2x : Ref4x;
    cfg.refresh.pull_in   = (seed % 3 != 0);
    cfg.tim.refi          = RefiW'(refi);
    cfg.feat.alert_window = 8'(AlertWindow);
    cfg.pwr.sr_en         = !$test$plusargs("sr_off");
    cfg.pwr.sr_idle       = 16'd40;
  end

  // ===========================================================================
  // Traffic and grants
  // ===========================================================================

  int busy_left;
  int idle_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      rank_pending <= '0;
      lp_ack       <= 1'b0;
      busy_left = 0;
      idle_left = 0;
    end else begin
      if (busy_left > 0) begin
        busy_left--;
        rank_pending[0] <= 1'b1;
        if (busy_left == 0) idle_left = $urandom_range(8 * interval, 10);
      end else if (idle_left > 0) begin
        idle_left--;
        rank_pending[0] <= 1'b0;
      end else begin
        busy_left = $urandom_range(3 * interval, 5);
      end
      lp_ack <= lp_req;
    end
  end

  // REF stand apart by a tRFC, other commands wait a random number of cycles
  longint now;
  longint last_ref;

  // The request is registered and cleared after a grant, so a granted
  // command is gone in the next cycle
  bit granted;

  always @(negedge clk) begin
    if (rst_n && granted && mnt_req.cmd != McNone) begin
      errors++;
      $display("[%0d] ERROR %s offered in the cycle after a grant", now, mnt_req.cmd.name());
    end
    granted = mnt_gnt;
    mnt_gnt = 1'b0;
    if (rst_n && mnt_req.cmd != McNone) begin
      if (mnt_req.cmd == McRef)
        mnt_gnt = (now - last_ref >= RefSpacing) && ($urandom_range(3, 0) != 0);
      else mnt_gnt = ($urandom_range(3, 0) != 0);
    end
  end

  // ===========================================================================
  // Device count
  // ===========================================================================

  // The device counts intervals only while awake, keeps both its postponed
  // and its pulled-in refreshes through self-refresh, and keeps its own REF
  // count modulo the mode. An ignored SRE leaves it awake, and the recovery
  // SRX is then a power-down exit to it.
  longint awake;
  int     refs;
  int     fgr_count;
  int     extra_owed;
  bit     ref_since_exit;
  int     asleep;
  longint srx_at;
  int     entry_refs;
  int     entry_fgr;
  int     entry_extra;
  longint entry_awake;
  longint entry_run;
  longint sre_at;
  longint mark_at;
  longint extra_from;
  longint busy_until;
  bit     lost;

  int     sre_count;
  int     lost_sre;
  int     executed_sre;
  int     dropped_ref;
  int     extras_sent;
  int     most_ahead;
  int     most_behind;
  int     resets;
  int     most_uncertain;

  // Device count before the last REF, restored when the device ignored it
  int     before_refs;
  int     before_fgr;
  int     before_extra;
  int     before_extras_sent;
  bit     before_since_exit;

  function automatic longint elapsed_floor();
    return awake / interval;
  endfunction

  function automatic longint elapsed_ceil();
    return (awake + interval - 1) / interval;
  endfunction

  function automatic bit coin();
    return all_executed || ($urandom_range(1, 0) == 1);
  endfunction

  // Pull-in and postpone limit, one side at a time
  function automatic void check_limit(int count, inout int most, input string side);
    if (count > most) most = count;
    if (count <= limit) return;
    errors++;
    $display("[%0d] ERROR %0d refreshes %s, limit %0d", now, count, side, limit);
  endfunction

  task automatic device_ref();
    before_refs        = refs;
    before_fgr         = fgr_count;
    before_extra       = extra_owed;
    before_extras_sent = extras_sent;
    before_since_exit  = ref_since_exit;
    fgr_count++;
    ref_since_exit = 1'b1;
    if (extra_owed > 0) begin
      extra_owed--;
      extras_sent++;
      return;
    end
    refs++;
    check_limit(int'(refs - elapsed_ceil()), most_ahead, "pulled in");
  endtask

  task automatic device_exit();
    asleep         = 0;
    extra_owed     = (fgr_count % mode != 0) ? mode : 0;
    fgr_count      = 0;
    srx_at         = now;
    ref_since_exit = 1'b0;
  endtask

  // ===========================================================================
  // Controller account
  // ===========================================================================

  // The controller counts ticks on a run time that stops only in a settled
  // self-refresh. Its debt is the ticks minus the regular REF that were not
  // lost. Every uncertain REF adds to the spare count, and one past 2L - 1
  // must stop the controller two cycles later, as must a debt past L. A lost
  // SRE counts as one more than the whole intervals of its recovery, which
  // bounds its share of the spare count, so the exact budget holds only with
  // self-refresh off.
  longint run_time;
  int     kept_refs;
  int     uncertain;
  int     reset_at;
  longint overrun_at;
  longint ref_at;
  bit     ref_was_extra;
  int     design_debt;
  int     design_spare;

  function automatic int bench_debt();
    return int'(run_time / interval) - kept_refs;
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  // A reset starts the device over as well, as the initialization after it
  // would. The threshold keeps each reset period below the budget of
  // uncertain REF.
  int reset_left = 3;
  int init_left;

  task automatic start_over();
    awake          = 0;
    run_time       = 0;
    refs           = 0;
    kept_refs      = 0;
    fgr_count      = 0;
    extra_owed     = 0;
    ref_since_exit = 1'b0;
    asleep         = 0;
    srx_at         = 0;
    sre_at         = 0;
    ref_at         = 0;
    mark_at        = 0;
    busy_until     = 0;
    extra_from     = 0;
    overrun_at     = 0;
    uncertain      = 0;
    reset_at       = $urandom_range(budget - 1, limit / 2);
  endtask

  task automatic check_start_over();
    design_debt  = $signed(u_dut.g_rank[0].u_refresh.debt_q);
    design_spare = $signed(u_dut.g_rank[0].u_refresh.spare_q);
    if (design_debt != 0 || design_spare != 0 || u_dut.count_doubt[0] ||
        u_dut.g_rank[0].u_rank.state_q != u_dut.g_rank[0].u_rank.RankAwake ||
        u_dut.g_rank[0].u_rank.extra_q != 0 || mnt_hold != '0 ||
        rank_sleep != '0 || rank_self_refresh != '0 || ref_postponed != '0 || ref_overrun ||
        lp_req || mnt_req.cmd != McNone) begin
      errors++;
      $display("[%0d] ERROR rank state kept through reset", now);
    end
  endtask

  task automatic count_uncertain(int count);
    uncertain += count;
    if (uncertain > most_uncertain) most_uncertain = uncertain;
    if (uncertain > budget && overrun_at == 0 && !cfg.pwr.sr_en) overrun_at = now + 2;
  endtask

  // ===========================================================================
  // Alerts
  // ===========================================================================

  task automatic finish_run();
    $display(
        "MEASURE %0dx pull-in %0d: %0d SRE, %0d lost (%0d executed), %0d lost REF ignored, %0d extras, most ahead %0d, most behind %0d, %0d resets, most uncertain %0d",
        mode, cfg.refresh.pull_in, sre_count, lost_sre, executed_sre, dropped_ref, extras_sent,
        most_ahead, most_behind, resets, most_uncertain);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  endtask

  always @(posedge clk) begin
    now++;
    lost_mark <= 1'b0;

    // Reset and initialization
    if (reset_left > 0) begin
      reset_left--;
      replay_busy <= 1'b0;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        init_left = 2;
        start_over();
      end
    end else if (init_left > 0) begin
      init_left--;
      if (init_left == 0) begin
        check_start_over();
        init_done <= 1'b1;
      end
    end else begin

      // Debt and spare count of the last cycle. The debt is not checked in an
      // SRE window, and the spare count is only bounded while SREs can be lost.
      design_debt  = $signed(u_dut.g_rank[0].u_refresh.debt_q);
      design_spare = $signed(u_dut.g_rank[0].u_refresh.spare_q);
      if (asleep != 1 && overrun_at == 0 && design_debt != bench_debt()) begin
        errors++;
        $display("[%0d] ERROR debt %0d, expected %0d", now, design_debt, bench_debt());
      end
      if (overrun_at == 0 &&
          (cfg.pwr.sr_en ? design_spare > uncertain : design_spare != uncertain)) begin
        errors++;
        $display("[%0d] ERROR spare count %0d, expected %0d", now, design_spare, uncertain);
      end

      // A device that executed a lost SRE leaves self-refresh with the recovery
      if (asleep == 2 && u_dut.forfeit[0]) device_exit();
      if (asleep == 0) awake++;
      if (asleep != 1) run_time++;
      if (now == mark_at) begin
        lost_mark <= 1'b1;
        busy_until = now + $urandom_range(recovery, 2);
      end
      replay_busy <= (now < busy_until);

      // Granted commands
      if (mnt_gnt && $test$plusargs("verbose"))
        $display(
            "[%0d] %s refs %0d intervals %0d count %0d extras %0d debt %0d spare %0d doubt %0d",
            now,
            mnt_req.cmd.name(),
            refs,
            elapsed_ceil(),
            fgr_count,
            extra_owed,
            $signed(
                u_dut.g_rank[0].u_refresh.debt_q
            ),
            $signed(
                u_dut.g_rank[0].u_refresh.spare_q
            ),
            u_dut.count_doubt[0]
        );
      if (lost_mark && $test$plusargs("verbose")) $display("[%0d] lost mark", now);

      // A mark loses the REF granted up to ALERT.window + 1 cycles before it
      lost = lost_mark && (ref_at != 0) && (now - ref_at <= AlertWindow + 1);
      if (lost != u_dut.g_rank[0].u_rank.ref_lost) begin
        errors++;
        $display("[%0d] ERROR lost REF %0d, controller %0d", now, lost,
                 u_dut.g_rank[0].u_rank.ref_lost);
      end

      // A lost REF is not replayed, and the device may have ignored it
      if (lost) begin
        if (!ref_was_extra) begin
          kept_refs--;
          count_uncertain(1);
        end
        if (!coin()) begin
          dropped_ref++;
          refs           = before_refs;
          fgr_count      = before_fgr;
          extra_owed     = before_extra;
          extras_sent    = before_extras_sent;
          ref_since_exit = before_since_exit;
        end
        if (ref_was_extra) extra_from = now;
      end

      if (mnt_gnt) begin
        unique case (mnt_req.cmd)
          McRef: begin
            last_ref      = now;
            ref_at        = now;
            ref_was_extra = u_dut.extra_done[0];
            if (ref_was_extra) count_uncertain(1);
            else kept_refs++;
            device_ref();
            if ($urandom_range(ref_alert_odds, 0) == 0 && mark_at < now)
              mark_at = now + $urandom_range(AlertWindow + 2, 1);
          end
          McSre: begin
            sre_count++;
            if (!cfg.pwr.sr_en) begin
              errors++;
              $display("[%0d] ERROR SRE with PWR2.sr_en clear", now);
            end
            if (extra_owed > 0) begin
              errors++;
              $display("[%0d] ERROR SRE with %0d extra REF owed", now, extra_owed);
            end
            if (!ref_since_exit && srx_at != 0) begin
              errors++;
              $display("[%0d] ERROR SRE without a REF since SRX", now);
            end
            entry_refs  = refs;
            entry_fgr   = fgr_count;
            entry_extra = extra_owed;
            entry_awake = awake;
            entry_run   = run_time;
            sre_at      = now;
            asleep      = 1;
            if ($urandom_range(9, 0) < sre_alert_tenths && mark_at < now)
              mark_at = now + $urandom_range(AlertWindow + 1, 1);
          end
          McSrx:   device_exit();
          default: ;
        endcase
      end

      // A lost SRE, executed or ignored. The controller counted on through it.
      lost = lost_mark && (asleep == 1) && (now > sre_at) && (now - sre_at <= AlertWindow + 1);
      if (lost != (u_dut.g_rank[0].u_rank.state_q == u_dut.g_rank[0].u_rank.RankSelf &&
                   u_dut.g_rank[0].u_rank.state_d == u_dut.g_rank[0].u_rank.RankLost)) begin
        errors++;
        $display("[%0d] ERROR lost SRE %0d, controller disagrees", now, lost);
      end
      if (lost) begin
        lost_sre++;
        run_time = entry_run + (now - sre_at);
        if (!coin()) begin
          refs       = entry_refs;
          fgr_count  = entry_fgr;
          extra_owed = entry_extra;
          awake      = entry_awake + (now - sre_at);
          asleep     = 0;
        end else begin
          executed_sre++;
          asleep = 2;
        end
      end

      // A device that executed the lost SRE missed at most one interval more
      // than the recovery took
      if (u_dut.forfeit[0]) begin
        count_uncertain(1 + int'((now - sre_at) / interval));
        if ($test$plusargs("verbose"))
          $display(
              "[%0d] lost SRE recovered after %0d cycles, spare %0d",
              now,
              now - sre_at,
              design_spare
          );
      end

      // A lost extra without room waits for the next tick
      if (srx_at > extra_from) extra_from = srx_at;

      // Both limits and the extras of the last SRX
      if (asleep == 0) begin
        check_limit(int'(refs - elapsed_ceil()), most_ahead, "pulled in");
        check_limit(int'(elapsed_floor() - refs), most_behind, "postponed");
        if (elapsed_floor() - refs > limit) finish_run();
        if (extra_owed > 0 && now - extra_from > interval + 2 * mode * RefSpacing + 200) begin
          errors++;
          $display("[%0d] ERROR %0d extra REF owed %0d cycles after SRX", now, extra_owed,
                   now - srx_at);
          extra_owed = 0;
        end
      end

      if (asleep != 1 && bench_debt() > limit && overrun_at == 0) overrun_at = now + 2;

      // Refresh overrun, exactly when the debt or the uncertain REF pass their limits
      if (ref_overrun && now != overrun_at) begin
        errors++;
        $display("[%0d] ERROR refresh overrun, expected at %0d", now, overrun_at);
      end
      if (overrun_at != 0 && now == overrun_at && !ref_overrun) begin
        errors++;
        $display("[%0d] ERROR no refresh overrun with debt %0d and %0d uncertain REF", now,
                 bench_debt(), uncertain);
      end
      if (overrun_at != 0 && now >= overrun_at) begin
        $display("MEASURE refresh overrun at cycle %0d with debt %0d and %0d uncertain REF", now,
                 bench_debt(), uncertain);
        if (!budget_run && !storm_run) begin
          errors++;
          $display("[%0d] ERROR refresh overrun in a run with resets", now);
        end
        if (budget_run && uncertain <= budget) begin
          errors++;
          $display("[%0d] ERROR debt overrun before the budget of uncertain REF", now);
        end
        finish_run();
      end

      if (errors > 10) finish_run();
      if (now >= cycles) begin
        if (budget_run) begin
          errors++;
          $display("[%0d] ERROR budget of uncertain REF not reached, %0d", now, uncertain);
        end
        finish_run();
      end

      // Random reset, and one before the next uncertain REF could pass the budget
      if (resets_on && (uncertain >= reset_at || $urandom_range(reset_odds - 1, 0) == 0)) begin
        resets++;
        rst_n       <= 1'b0;
        init_done   <= 1'b0;
        replay_busy <= 1'b0;
        reset_left = 3;
      end
    end
  end

endmodule
