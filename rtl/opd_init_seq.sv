// =============================================================================
// opd_init_seq.sv : power-up, mode registers and DFI updates
// =============================================================================

module opd_init_seq
  import opd_pkg::*;
(
    input logic     clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input opd_cfg_t cfg_i,

    // Power-up sequence
    input  logic                     init_start_i,
    output logic                     init_busy_o,
    output logic                     init_done_o,
    output opd_mcmd_t                init_cmd_o,
    output logic      [MaxRanks-1:0] init_cke_o,
    output logic                     init_reset_n_o,
    output logic                     dfi_init_start_o,
    input  logic                     dfi_init_complete_i,

    // Run-time mode-register write
    input  logic                     mrs_valid_i,
    input  opd_mcmd_t                mrs_cmd_i,
    input  logic                     mrs_chan_i,
    output logic                     mrs_done_o,
    output logic                     mrs_record_o,
    output logic                     mrs_switch_o,
    output opd_mcmd_t                mnt_req_o,
    output logic      [MaxRanks-1:0] mnt_hold_o,
    input  logic                     mnt_gnt_i,

    // Quiet bus and DFI updates
    output logic       quiesce_req_o,
    input  logic       quiesce_ack_i,
    input  logic       rd_idle_i,
    output logic       upd_hold_o,
    input  logic       cmd_quiet_i,
    output logic       ref_flush_o,
    input  logic       ref_clear_i,
    output logic       dfi_ctrlupd_req_o,
    input  logic       dfi_ctrlupd_ack_i,
    input  logic       dfi_phyupd_req_i,
    // Every PHY update type is served the same way
    // verilator lint_off UNUSEDSIGNAL
    input  logic [1:0] dfi_phyupd_type_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       dfi_phyupd_ack_o
);

  // ===========================================================================
  // Configuration copy
  // ===========================================================================

  // Only the timing, geometry, power and mode-register fields are used here
  // verilator lint_off UNUSEDSIGNAL
  opd_cfg_t cfg_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= opd_regs_pkg::CfgReset;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // Power-up waits are in units of 16 cycles
  // verilog_format: off
  localparam int unsigned WaitW      = 20;
  localparam int unsigned NumMr      = 7;
  localparam int unsigned StepW      = 3;
  localparam int unsigned UpdCountW  = 4;
  localparam int unsigned CalmW      = 9;
  localparam int unsigned SettleLoad = 7;
  // verilog_format: on

  typedef logic [WaitW-1:0] wait_t;

  typedef enum logic [3:0] {
    InitIdle,
    InitPhy,
    InitResetLow,
    InitCkeLow,
    InitXpr,
    InitMrs,
    InitZq,
    InitZqWait,
    InitDone
  } init_state_e;

  typedef enum logic [3:0] {
    MrsIdle,
    MrsHold,
    MrsDrain,
    MrsPrea,
    MrsIssue,
    MrsWait,
    MrsSwitch,
    MrsSettle,
    MrsDone
  } mrs_state_e;

  typedef enum logic [2:0] {
    UpdIdle,
    UpdCtrlFlush,
    UpdCtrlQuiesce,
    UpdCtrlReq,
    UpdPhyFlush,
    UpdPhyQuiesce,
    UpdPhyAck
  } upd_state_e;

  // Controller cycles that cover a wait in nCK
  function automatic wait_t nck_cycles(logic [TimLongW-1:0] nck);
    return wait_t'((WaitW'(nck) + wait_t'(DfiPhases - 1)) >> 2);
  endfunction

  // Down-counter load for a wait of n cycles
  function automatic wait_t wait_load(wait_t cycles);
    return (cycles == '0) ? '0 : cycles - wait_t'(1);
  endfunction

  // JEDEC order of the mode registers
  function automatic logic [2:0] mr_of_step(logic [StepW-1:0] step);
    case (step)
      3'd0:    return 3'd3;
      3'd1:    return 3'd6;
      3'd2:    return 3'd5;
      3'd3:    return 3'd4;
      3'd4:    return 3'd2;
      3'd5:    return 3'd1;
      default: return 3'd0;
    endcase
  endfunction

  init_state_e                 init_state_q;
  init_state_e                 init_state_d;
  wait_t                       init_wait_q;
  wait_t                       init_wait_d;
  logic        [    StepW-1:0] step_q;
  logic        [    StepW-1:0] step_d;
  logic        [    RankW-1:0] rank_q;
  logic        [    RankW-1:0] rank_d;
  opd_mcmd_t                   init_cmd_q;
  opd_mcmd_t                   init_cmd_d;
  logic        [ MaxRanks-1:0] configured_ranks;
  logic                        last_rank;
  logic        [          2:0] step_mr;
  wait_t                       mrd_gap;
  wait_t                       mod_gap;
  wait_t                       zq_gap;
  wait_t                       xpr_gap;

  mrs_state_e                  mrs_state_q;
  mrs_state_e                  mrs_state_d;
  opd_mcmd_t                   mrs_cmd_q;
  logic        [       TimW:0] mrs_wait_q;
  logic        [       TimW:0] mrs_wait_d;
  logic        [ MaxRanks-1:0] mrs_rank_bit;
  logic                        mrs_chan_q;
  logic        [    RankW-1:0] mrs_rank_q;
  logic        [    RankW-1:0] mrs_rank_d;
  logic                        mrs_last_rank;
  logic                        chan_active;
  logic                        chan_quiesce_q;
  logic        [    CalmW-1:0] calm_q;
  logic                        drained;

  upd_state_e                  upd_state_q;
  upd_state_e                  upd_state_d;
  logic        [IntervalW-1:0] interval_q;
  logic        [IntervalW-1:0] interval_next;
  logic                        ctrlupd_due_q;
  logic                        ctrlupd_ack_seen_q;
  logic        [UpdCountW-1:0] ctrlupd_count_q;
  logic                        ctrlupd_timeout;
  logic                        quiesce_req_q;
  logic                        upd_hold_q;
  logic                        ref_flush_q;
  logic        [    CalmW-1:0] upd_calm_q;
  logic                        upd_drained;
  logic                        ctrlupd_req_q;
  logic                        phyupd_ack_q;

  // ===========================================================================
  // Power-up sequence
  // ===========================================================================

  assign configured_ranks = {cfg_q.map.two_ranks, 1'b1};
  assign last_rank = (rank_q == RankW'(1)) || !cfg_q.map.two_ranks;
  assign step_mr = mr_of_step(step_q);

  assign mrd_gap = wait_load(nck_cycles(TimLongW'(cfg_q.tim.mrd)));
  assign mod_gap = wait_load(nck_cycles(TimLongW'(cfg_q.tim.mod)));
  assign xpr_gap = wait_load(nck_cycles(cfg_q.tim.xpr));

  // The DLL reset of MR0 needs tDLLK, which equals tXSDLL
  assign zq_gap = wait_load(
      (cfg_q.tim.zqinit > cfg_q.tim.xsdll) ? nck_cycles(
          cfg_q.tim.zqinit
      ) : nck_cycles(
          cfg_q.tim.xsdll)
  );

  always_comb begin
    init_state_d = init_state_q;
    init_wait_d  = (init_wait_q != '0) ? init_wait_q - wait_t'(1) : '0;
    step_d       = step_q;
    rank_d       = rank_q;
    init_cmd_d   = '0;

    case (init_state_q)
      InitIdle: begin
        if (init_start_i) begin
          init_state_d = InitPhy;
        end
      end

      InitPhy: begin
        if (dfi_init_complete_i) begin
          init_state_d = InitResetLow;
          init_wait_d  = wait_load({cfg_q.init.reset_low, 4'b0000});
        end
      end

      InitResetLow: begin
        if (init_wait_q == '0) begin
          init_state_d = InitCkeLow;
          init_wait_d  = wait_load({cfg_q.init.cke_wait, 4'b0000});
        end
      end

      InitCkeLow: begin
        if (init_wait_q == '0) begin
          init_state_d = InitXpr;
          init_wait_d  = xpr_gap;
        end
      end

      InitXpr: begin
        if (init_wait_q == '0) begin
          init_state_d = InitMrs;
          step_d       = '0;
          rank_d       = '0;
        end
      end

      InitMrs: begin
        if (init_wait_q == '0) begin
          init_cmd_d.cmd  = McMrs;
          init_cmd_d.rank = rank_q;
          init_cmd_d.bg   = BgW'(step_mr[2]);
          init_cmd_d.ba   = step_mr[1:0];
          init_cmd_d.addr = DfiAddrW'(cfg_q.mr[step_mr]);
          init_wait_d     = mrd_gap;
          rank_d          = last_rank ? '0 : rank_q + RankW'(1);
          if (last_rank) begin
            step_d = step_q + StepW'(1);
            if (step_q == StepW'(NumMr - 1)) begin
              init_state_d = InitZq;
              init_wait_d  = mod_gap;
            end
          end
        end
      end

      InitZq: begin
        if (init_wait_q == '0) begin
          init_cmd_d.cmd  = McZqcl;
          init_cmd_d.rank = rank_q;
          rank_d          = last_rank ? '0 : rank_q + RankW'(1);
          if (last_rank) begin
            init_state_d = InitZqWait;
            init_wait_d  = zq_gap;
          end
        end
      end

      InitZqWait: begin
        if (init_wait_q == '0) begin
          init_state_d = InitDone;
        end
      end

      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_state_q <= InitIdle;
      init_wait_q  <= '0;
      step_q       <= '0;
      rank_q       <= '0;
      init_cmd_q   <= '0;
    end else begin
      init_state_q <= init_state_d;
      init_wait_q  <= init_wait_d;
      step_q       <= step_d;
      rank_q       <= rank_d;
      init_cmd_q   <= init_cmd_d;
    end
  end

  assign init_busy_o = !(init_state_q inside {InitIdle, InitDone});
  assign init_done_o = (init_state_q == InitDone);
  assign init_cmd_o = init_cmd_q;
  assign dfi_init_start_o = (init_state_q == InitPhy);
  assign init_reset_n_o = !(init_state_q inside {InitIdle, InitPhy, InitResetLow});
  assign init_cke_o       = (init_state_q inside {InitIdle, InitPhy, InitResetLow, InitCkeLow}) ?
                            '0 : configured_ranks;

  // ===========================================================================
  // Run-time MRS
  // ===========================================================================

  // Quiet cycles with no data in flight, no recovery and no command of ours.
  // Waiting past the alert window keeps every command issued under the old
  // settings out of a replay under the new ones.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calm_q <= '0;
    end else if (!quiesce_ack_i || mnt_gnt_i) begin
      calm_q <= '0;
    end else if (calm_q != '1) begin
      calm_q <= calm_q + 1'b1;
    end
  end

  assign drained       = quiesce_ack_i && rd_idle_i && (calm_q > CalmW'(cfg_q.feat.alert_window));
  assign mrs_last_rank = !mrs_chan_q || (mrs_rank_q == RankW'(1)) || !cfg_q.map.two_ranks;
  assign chan_active   = mrs_chan_q && (mrs_state_q != MrsIdle);

  // A done cycle separates two commands, so the register file has moved its
  // request on before it can be taken again.
  always_comb begin
    mrs_state_d = mrs_state_q;
    mrs_wait_d  = (mrs_wait_q != '0) ? mrs_wait_q - 1'b1 : '0;
    mrs_rank_d  = mrs_rank_q;

    case (mrs_state_q)
      MrsIdle: begin
        if (mrs_valid_i && init_done_o) begin
          mrs_state_d = MrsHold;
          mrs_rank_d  = mrs_chan_i ? '0 : mrs_cmd_i.rank;
        end
      end

      // A channel-wide MRS lets an update in progress finish first
      MrsHold: begin
        if (!mrs_chan_q) begin
          mrs_state_d = MrsPrea;
        end else if (upd_state_q == UpdIdle) begin
          mrs_state_d = MrsDrain;
        end
      end

      MrsDrain: begin
        if (drained) begin
          mrs_state_d = MrsPrea;
        end
      end

      MrsPrea: begin
        if (mnt_gnt_i) begin
          mrs_state_d = MrsIssue;
        end
      end

      MrsIssue: begin
        if (mnt_gnt_i) begin
          mrs_state_d = MrsWait;
          mrs_wait_d  = (TimW + 1)'(({1'b0, cfg_q.tim.mod} + (TimW + 1)'(DfiPhases - 1)) >> 2);
        end
      end

      MrsWait: begin
        if (mrs_wait_q == '0) begin
          if (!mrs_last_rank) begin
            mrs_state_d = MrsPrea;
            mrs_rank_d  = mrs_rank_q + RankW'(1);
          end else if (!mrs_chan_q) begin
            mrs_state_d = MrsDone;
          end else if (drained) begin
            mrs_state_d = MrsSwitch;
          end
        end
      end

      // The registers that follow the settings need a few cycles to settle
      MrsSwitch: begin
        mrs_state_d = MrsSettle;
        mrs_wait_d  = (TimW + 1)'(SettleLoad);
      end

      MrsSettle: begin
        if (mrs_wait_q == '0) begin
          mrs_state_d = MrsDone;
        end
      end

      default: mrs_state_d = MrsIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrs_state_q    <= MrsIdle;
      mrs_wait_q     <= '0;
      mrs_cmd_q      <= '0;
      mrs_chan_q     <= 1'b0;
      mrs_rank_q     <= '0;
      chan_quiesce_q <= 1'b0;
    end else begin
      mrs_state_q <= mrs_state_d;
      mrs_wait_q <= mrs_wait_d;
      mrs_rank_q <= mrs_rank_d;
      chan_quiesce_q <= mrs_chan_q &&
                        (mrs_state_d inside {MrsDrain, MrsPrea, MrsIssue, MrsWait, MrsSwitch, MrsSettle});
      if (mrs_state_q == MrsIdle) begin
        mrs_cmd_q  <= mrs_cmd_i;
        mrs_chan_q <= mrs_chan_i;
      end
    end
  end

  assign mrs_rank_bit = MaxRanks'(1) << mrs_rank_q;
  assign mrs_done_o   = (mrs_state_q == MrsDone);
  assign mrs_record_o = mrs_chan_q && (mrs_state_q == MrsDrain) && (mrs_state_d == MrsPrea);
  assign mrs_switch_o = (mrs_state_q == MrsSwitch);

  always_comb begin
    mnt_hold_o = '0;
    if (mrs_chan_q && (mrs_state_q inside {MrsHold, MrsDrain, MrsPrea, MrsIssue, MrsWait,
                                           MrsSwitch, MrsSettle})) begin
      mnt_hold_o = configured_ranks;
    end else if (mrs_state_q inside {MrsHold, MrsPrea, MrsIssue, MrsWait}) begin
      mnt_hold_o = mrs_rank_bit;
    end
  end

  always_comb begin
    mnt_req_o = '0;
    case (mrs_state_q)
      MrsPrea: begin
        mnt_req_o.cmd  = McPrea;
        mnt_req_o.rank = mrs_rank_q;
      end
      MrsIssue: begin
        mnt_req_o      = mrs_cmd_q;
        mnt_req_o.rank = mrs_rank_q;
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Controller and PHY updates
  // ===========================================================================

  // Controller update interval
  assign interval_next = interval_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q    <= '0;
      ctrlupd_due_q <= 1'b0;
    end else if (!cfg_q.pwr.ctrlupd_en || !init_done_o) begin
      interval_q    <= '0;
      ctrlupd_due_q <= 1'b0;
    end else begin
      if (interval_next >= cfg_q.pwr.ctrlupd_interval) begin
        interval_q    <= '0;
        ctrlupd_due_q <= 1'b1;
      end else begin
        interval_q <= interval_next;
      end
      if (upd_state_q == UpdCtrlFlush) begin
        ctrlupd_due_q <= 1'b0;
      end
    end
  end

  // A PHY that never acknowledges gets the request for a fixed 16 cycles
  assign ctrlupd_timeout = !ctrlupd_ack_seen_q && !dfi_ctrlupd_ack_i && (ctrlupd_count_q == '1);

  // Cycles with every source held, no command in the issue register and no
  // data in flight. The handshake waits past the alert window, so no alert
  // recovery can start while it is high.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_calm_q <= '0;
    end else if (!upd_hold_q || !quiesce_ack_i || !cmd_quiet_i) begin
      upd_calm_q <= '0;
    end else if (upd_calm_q != '1) begin
      upd_calm_q <= upd_calm_q + 1'b1;
    end
  end

  assign upd_drained = quiesce_ack_i && rd_idle_i && (upd_calm_q > CalmW'(cfg_q.feat.alert_window));

  // The PHY request is served first, because the PHY bounds its wait. Every
  // owed REF is issued before the bus is held, so a long update starts with
  // the whole postpone limit ahead of it.
  always_comb begin
    upd_state_d = upd_state_q;
    case (upd_state_q)
      UpdIdle: begin
        if (chan_active) begin
          upd_state_d = UpdIdle;
        end else if (init_done_o && dfi_phyupd_req_i) begin
          upd_state_d = UpdPhyFlush;
        end else if (ctrlupd_due_q) begin
          upd_state_d = UpdCtrlFlush;
        end
      end

      UpdCtrlFlush: begin
        if (ref_clear_i) begin
          upd_state_d = UpdCtrlQuiesce;
        end
      end

      UpdCtrlQuiesce: begin
        if (upd_drained) begin
          upd_state_d = UpdCtrlReq;
        end
      end

      UpdCtrlReq: begin
        if ((ctrlupd_ack_seen_q && !dfi_ctrlupd_ack_i) || ctrlupd_timeout) begin
          upd_state_d = UpdIdle;
        end
      end

      UpdPhyFlush: begin
        if (!dfi_phyupd_req_i) begin
          upd_state_d = UpdIdle;
        end else if (ref_clear_i) begin
          upd_state_d = UpdPhyQuiesce;
        end
      end

      UpdPhyQuiesce: begin
        if (!dfi_phyupd_req_i) begin
          upd_state_d = UpdIdle;
        end else if (upd_drained) begin
          upd_state_d = UpdPhyAck;
        end
      end

      UpdPhyAck: begin
        if (!dfi_phyupd_req_i) begin
          upd_state_d = UpdIdle;
        end
      end

      default: upd_state_d = UpdIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_state_q        <= UpdIdle;
      ctrlupd_ack_seen_q <= 1'b0;
      ctrlupd_count_q    <= '0;
      quiesce_req_q      <= 1'b0;
      upd_hold_q         <= 1'b0;
      ref_flush_q        <= 1'b0;
      ctrlupd_req_q      <= 1'b0;
      phyupd_ack_q       <= 1'b0;
    end else begin
      upd_state_q   <= upd_state_d;
      quiesce_req_q <= (upd_state_d inside {UpdCtrlQuiesce, UpdCtrlReq, UpdPhyQuiesce, UpdPhyAck});
      upd_hold_q    <= (upd_state_d inside {UpdCtrlQuiesce, UpdCtrlReq, UpdPhyQuiesce, UpdPhyAck});
      ref_flush_q   <= (upd_state_d inside {UpdCtrlFlush, UpdPhyFlush});
      ctrlupd_req_q <= (upd_state_d == UpdCtrlReq);
      phyupd_ack_q  <= (upd_state_d == UpdPhyAck);
      if (upd_state_q == UpdCtrlReq) begin
        ctrlupd_count_q    <= (ctrlupd_count_q == '1) ? ctrlupd_count_q : ctrlupd_count_q + 1'b1;
        ctrlupd_ack_seen_q <= ctrlupd_ack_seen_q || dfi_ctrlupd_ack_i;
      end else begin
        ctrlupd_count_q    <= '0;
        ctrlupd_ack_seen_q <= 1'b0;
      end
    end
  end

  assign quiesce_req_o     = quiesce_req_q || chan_quiesce_q;
  assign upd_hold_o        = upd_hold_q;
  assign ref_flush_o       = ref_flush_q;
  assign dfi_ctrlupd_req_o = ctrlupd_req_q;
  assign dfi_phyupd_ack_o  = phyupd_ack_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_init_cmd_in_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_cmd_o.cmd != McNone |-> init_busy_o);

  a_init_cmd_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_cmd_o.cmd inside {McNone, McMrs, McZqcl});

  a_init_rank_configured :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_cmd_o.cmd != McNone |-> configured_ranks[init_cmd_o.rank]);

  a_busy_done_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(init_busy_o && init_done_o));

  a_done_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_o |=> init_done_o);

  a_cke_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |init_cke_o |-> init_reset_n_o);

  a_mnt_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mnt_req_o.cmd != McNone && !mnt_gnt_i |=> $stable(mnt_req_o));

  a_gnt_with_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mnt_gnt_i |-> mnt_req_o.cmd != McNone);

  a_req_under_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mnt_req_o.cmd != McNone |-> mnt_hold_o[mnt_req_o.rank]);

  // The scheduler blocks a rank from the hold of the cycle before
  logic [MaxRanks-1:0] a_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_hold_q <= '0;
    end else begin
      a_hold_q <= mnt_hold_o;
    end
  end

  a_req_after_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mnt_req_o.cmd != McNone |-> a_hold_q[mnt_req_o.rank]);

  a_mrs_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mrs_done_o |=> !mrs_done_o);

  a_switch_on_quiet_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mrs_switch_o |-> rd_idle_i && (mnt_hold_o == configured_ranks));

  a_no_update_in_chan_mrs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mrs_chan_q && (mrs_state_q inside {MrsDrain, MrsPrea, MrsIssue, MrsWait, MrsSwitch, MrsSettle})
    |-> (upd_state_q == UpdIdle));

  a_update_quiesced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dfi_ctrlupd_req_o || dfi_phyupd_ack_o |-> quiesce_req_o && upd_hold_o);

  a_update_after_calm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(dfi_ctrlupd_req_o || dfi_phyupd_ack_o) |-> $past(upd_drained) && $past(upd_hold_o));

  a_one_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(dfi_ctrlupd_req_o && dfi_phyupd_ack_o));

  a_phy_ack_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(dfi_phyupd_ack_o) |-> $past(dfi_phyupd_req_i));
`endif
// verilog_format: on

endmodule
