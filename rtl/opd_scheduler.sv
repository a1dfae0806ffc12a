// =============================================================================
// opd_scheduler.sv : second pick stage and issue bundle
// =============================================================================

module opd_scheduler
  import opd_pkg::*;
#(
    // A smaller build serves the layout. The ports keep their full size, and
    // the candidates and banks of a rank outside the build are ignored.
    parameter int unsigned Ranks = MaxRanks
) (
    input logic     clk_i,
    // The assertions use the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input opd_cfg_t cfg_i,

    // First pick stage
    input  opd_sched_cand_t cand_i,
    output opd_sched_ctl_t  ctl_o,

    // Bank state
    input opd_ready_t ready_i,
    // Only the open bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    input opd_rows_t  rows_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Command sources
    input  logic                                    init_busy_i,
    input  opd_mcmd_t                               init_cmd_i,
    input  opd_mcmd_t [NumMntSrc-1:0]               mnt_req_i,
    input  logic      [NumMntSrc-1:0][MaxRanks-1:0] mnt_hold_i,
    input  logic      [ MaxRanks-1:0]               act_fence_i,
    output logic      [NumMntSrc-1:0]               mnt_gnt_o,
    input  logic                                    quiesce_req_i,
    output logic                                    quiesce_ack_o,
    input  logic                                    upd_hold_i,
    output logic                                    data_idle_o,
    output logic                                    cmd_quiet_o,

    // RMW credit return
    input logic merge_pop_i,

    input logic        replay_busy_i,
    input opd_bundle_t replay_bundle_i,

    // Bundle
    output opd_bundle_t   pick_o,
    output opd_pick_hot_t pick_hot_o,
    output opd_bundle_t   issue_o
);

  // ===========================================================================
  // Configuration copy
  // ===========================================================================

  // Only the page, scheduling and latency fields are used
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

  localparam int unsigned BuiltGroups = Ranks * NumBg;
  localparam int unsigned BuiltBanks = Ranks * BanksPerRank;
  localparam int unsigned NumCas = 3 * BuiltGroups + 1;
  localparam int unsigned NumMiss = 2 * BuiltGroups;
  localparam int unsigned CasKeyW = 1 + 2 + 1 + AgeKeyW;
  localparam int unsigned MissKeyW = 2 + 1 + AgeKeyW;
  localparam int unsigned StallLimit = 64;
  localparam int unsigned StallW = 7;
  localparam int unsigned CreditW = $clog2(MergeDepth + 1);
  localparam int unsigned IdleW = 16;
  localparam int unsigned SlotWait = 64;
  localparam int unsigned SlotWaitW = 7;
  localparam int unsigned SlotLimit = 32;
  localparam int unsigned SlotLenW = 5;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  opd_page_e [ MaxRanks-1:0] policy_q;
  logic      [    IdleW-1:0] page_timer_q;
  logic      [          6:0] wr_hi_wm_q;
  logic      [          6:0] wr_lo_wm_q;
  logic      [   DrainW-1:0] drain_min_cfg_q;
  logic      [   DrainW-1:0] drain_max_cfg_q;
  logic      [          7:0] rank_run_q;
  logic                      two_ranks_q;
  logic      [DataWaitW-1:0] data_wait_q;

  // Cycles from a pick to the end of its data transfer, with a margin of two
  logic      [DataWaitW-1:0] wr_en;
  logic      [DataWaitW-1:0] rd_ret;

  assign wr_en  = DataWaitW'(1) +
                  DataWaitW'((DataWaitW'(cfg_q.phy.wr_phase) + DataWaitW'(cfg_q.phy.phy_wrlat)) >> 2);
  assign rd_ret = DataWaitW'(1) +
                  DataWaitW'((DataWaitW'(cfg_q.phy.rd_phase) + DataWaitW'(cfg_q.phy.rddata_en)) >> 2) +
                  DataWaitW'(cfg_q.phy.phy_rdlat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      policy_q        <= {MaxRanks{PageClosed}};
      page_timer_q    <= '1;
      wr_hi_wm_q      <= '1;
      wr_lo_wm_q      <= '0;
      drain_min_cfg_q <= '0;
      drain_max_cfg_q <= '1;
      rank_run_q      <= '0;
      two_ranks_q     <= 1'b0;
      data_wait_q     <= '1;
    end else begin
      policy_q        <= cfg_q.page.policy;
      page_timer_q    <= cfg_q.page.timer;
      wr_hi_wm_q      <= cfg_q.sched.wr_hi_wm;
      wr_lo_wm_q      <= cfg_q.sched.wr_lo_wm;
      drain_min_cfg_q <= cfg_q.sched.drain_min;
      drain_max_cfg_q <= cfg_q.sched.drain_max;
      rank_run_q      <= cfg_q.sched.rank_run;
      two_ranks_q     <= cfg_q.map.two_ranks;
      data_wait_q     <= DataWaitW'(1 + 2) + ((wr_en > rd_ret) ? wr_en : rd_ret);
    end
  end

  // ===========================================================================
  // Read and write modes
  // ===========================================================================

  logic              write_q;
  logic              write_now;
  logic [DrainW-1:0] drain_q;
  logic [DrainW-1:0] drain_d;
  logic [DrainW-1:0] run_q;
  logic [DrainW-1:0] run_d;
  logic [StallW-1:0] stall_q;
  logic [StallW-1:0] stall_d;
  logic              owed_q;
  logic [       1:0] rd_level;
  logic [       1:0] wr_level;
  logic              wm_high_q;
  logic              wm_low_q;
  logic              drain_min_q;
  logic              drain_max_q;
  logic              run_min_q;
  logic              stalled_q;
  logic              leave_by_max;

  assign rd_level = cand_i.rd_any ? cand_i.rd_prio : 2'd0;
  assign wr_level = cand_i.wr_any ? cand_i.wr_prio : 2'd0;

  // ===========================================================================
  // Write slot
  // ===========================================================================

  logic                 slot_q;
  logic                 slot_due_q;
  logic [SlotWaitW-1:0] slot_wait_q;
  logic [SlotWaitW-1:0] slot_wait_d;
  logic [ SlotLenW-1:0] slot_len_q;
  logic                 slot_hold;
  logic                 slot_ready;

  // Aged urgent reads outrank aged writes, so a steady urgent stream could
  // keep write mode out for good. An aged write kept waiting for SlotWait
  // cycles forces write mode for one slot of at most SlotLimit cycles.
  assign slot_wait_d = (write_q || (wr_level < 2'(PrioAged))) ? '0 :
                       slot_wait_q + SlotWaitW'(slot_wait_q != '1);
  assign slot_hold = slot_q && (slot_len_q < SlotLenW'(SlotLimit - 1)) && !drain_min_q &&
                     (wr_level >= 2'(PrioAged));

  // A slot is entered only while an aged write can move in write mode, as a
  // CAS candidate or as a miss whose row no read hit of a higher class
  // guards. A slot entered for a write whose row is held by such reads would
  // pass without a write CAS. The result is registered into slot_due_q.
  always_comb begin
    slot_ready = 1'b0;
    for (int r = 0; r < Ranks; r++) begin
      for (int g = 0; g < NumBg; g++) begin
        logic      [BankW-1:0] bank;
        opd_prio_e             prio;
        bank = BankW'((r * NumBg + g) * BanksPerBg) + BankW'(cand_i.wq_miss[r][g].daddr.ba);
        prio = cand_i.wq_miss[r][g].prio;
        slot_ready |= cand_i.wr_cas[r][g].valid && (cand_i.wr_cas[r][g].prio >= PrioAged);
        slot_ready |= cand_i.wq_miss[r][g].valid && !cand_i.wq_miss[r][g].rmw &&
                      (prio >= PrioAged) &&
                      !(cand_i.hit_rd[bank] && (cand_i.hit_rd_prio[bank] > prio));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q      <= 1'b0;
      slot_due_q  <= 1'b0;
      slot_wait_q <= '0;
      slot_len_q  <= '0;
    end else begin
      slot_wait_q <= slot_wait_d;
      slot_due_q  <= (slot_wait_d >= SlotWaitW'(SlotWait)) && slot_ready;
      if (!write_q && write_now && slot_due_q) begin
        slot_q     <= 1'b1;
        slot_len_q <= '0;
      end else if (!write_now || !slot_hold) begin
        slot_q     <= 1'b0;
        slot_len_q <= '0;
      end else begin
        slot_len_q <= slot_len_q + 1'b1;
      end
    end
  end

  // Counter limits are compared a cycle ahead on the next counter values,
  // and the watermarks on the registered queue count, to keep this stage
  // shallow. A watermark seen a cycle late only shifts a drain by a cycle.
  // As a liveness guard, a mode whose own direction has issued no CAS for
  // StallLimit cycles gives way to the other direction.

  // Urgent and aged work of either direction outranks the watermarks. Equal
  // aged levels alternate after a minimum run. Equal urgent levels go to the
  // reads at once, because a write is answered at its entry and only the
  // reads carry the urgent bound. Urgent writes then wait for the write slot.
  logic urgent_tie;
  logic aged_tie;
  logic mode_enter;
  logic mode_stay;
  logic stay_max;

  assign urgent_tie = (rd_level == wr_level) && rd_level[0];
  assign aged_tie   = (rd_level == wr_level) && (rd_level == 2'(PrioAged));

  always_comb begin
    mode_enter = cand_i.wr_any &&
                 (!cand_i.rd_any || slot_due_q ||
                  (wr_level > rd_level) ||
                  (aged_tie && run_min_q) ||
                  ((rd_level == 2'd0) && wm_high_q && !owed_q) ||
                  stalled_q);

    mode_stay = 1'b1;
    stay_max = 1'b1;
    if (!cand_i.wr_any) begin
      mode_stay = 1'b0;
    end else if (cand_i.rd_any && !slot_hold) begin
      if ((rd_level > wr_level) || urgent_tie || (aged_tie && drain_min_q) ||
          ((wr_level == 2'd0) && wm_low_q && drain_min_q)) begin
        mode_stay = 1'b0;
      end else if (((wr_level == 2'd0) && drain_max_q) || stalled_q) begin
        mode_stay = 1'b0;
        stay_max  = 1'b0;
      end
    end
  end

  assign write_now    = write_q ? mode_stay : mode_enter;
  assign leave_by_max = write_q && !stay_max;

  // The mode register is kept in three copies that each close their own
  // loop, so synthesis cannot merge them. write_pick_q feeds the CAS pick
  // alone, write_miss_q the ACT and PRE picks, and write_ctl_q the queues.
  logic write_pick_q;
  logic write_miss_q;
  logic write_ctl_q;
  logic write_pick;

  assign write_pick = write_pick_q ? mode_stay : mode_enter;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pick_q <= 1'b0;
      write_miss_q <= 1'b0;
      write_ctl_q  <= 1'b0;
    end else begin
      write_pick_q <= write_pick;
      write_miss_q <= write_miss_q ? mode_stay : mode_enter;
      write_ctl_q  <= write_ctl_q ? mode_stay : mode_enter;
    end
  end

  // ===========================================================================
  // Blocks
  // ===========================================================================

  logic [MaxRanks-1:0] hold_any;
  logic [MaxRanks-1:0] held_q;
  logic [MaxRanks-1:0] held;
  logic [MaxRanks-1:0] fenced_q;
  logic                stop;

  // A rank is closed to queue ACT and CAS from the cycle after a maintenance
  // source raises its hold. Every source raises the hold a cycle ahead of its
  // first command, so the registered hold also covers the rank of a request.
  // The ACT fence of a rank closes it to ACT alone, ahead of a hold.
  always_comb begin
    hold_any = '0;
    for (int s = 0; s < NumMntSrc; s++) begin
      hold_any |= mnt_hold_i[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      fenced_q <= '0;
    end else begin
      held_q   <= hold_any;
      fenced_q <= act_fence_i;
    end
  end

  assign held = held_q;

  assign stop = init_busy_i || quiesce_req_i || upd_hold_i;

  // ===========================================================================
  // Rank preference and RMW credit
  // ===========================================================================

  logic [  RankW-1:0] cur_rank_q;
  logic [  RankW-1:0] cur_rank_d;
  logic [        7:0] rank_cnt_q;
  logic [        7:0] rank_cnt_d;
  logic               switch_due_q;
  logic [CreditW-1:0] credit_q;

  function automatic logic rank_pref(opd_prio_e prio, logic [RankW-1:0] rank, logic [RankW-1:0] cur,
                                     logic due);
    return (prio < PrioAged) && ((rank == cur) ^ due);
  endfunction

  // ===========================================================================
  // CAS candidates
  // ===========================================================================

  // Read CAS, RMW reads and write CAS per group, then the forward
  opd_qcand_t [NumCas-1:0]              cas_cand;
  opd_qop_e   [NumCas-1:0]              cas_op;
  logic       [NumCas-1:0]              cas_ok;
  logic       [NumCas-1:0][CasKeyW-1:0] cas_key;
  opd_cas_t   [NumCas-1:0]              cas_cmd;
  logic       [NumCas-1:0]              cas_sel;
  logic       [NumCas-1:0]              from_wdb;

  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      for (int g = 0; g < NumBg; g++) begin
        cas_cand[r*NumBg+g]               = cand_i.rd_cas[r][g];
        cas_op[r*NumBg+g]                 = QopRead;
        cas_cand[BuiltGroups+r*NumBg+g]   = cand_i.rmw_cas[r][g];
        cas_op[BuiltGroups+r*NumBg+g]     = QopRmw;
        cas_cand[2*BuiltGroups+r*NumBg+g] = cand_i.wr_cas[r][g];
        cas_op[2*BuiltGroups+r*NumBg+g]   = QopWrite;
      end
    end
    cas_cand[NumCas-1] = cand_i.fwd;
    cas_op[NumCas-1]   = QopFwd;

    // An RMW candidate whose widx names another write takes its old line
    // from that write's WDB word and sends no DRAM command
    for (int c = 0; c < NumCas; c++) begin
      from_wdb[c] = (cas_op[c] == QopRmw) && (cas_cand[c].widx != cas_cand[c].idx);
    end

    for (int c = 0; c < NumCas; c++) begin
      logic [BankW-1:0] bank;
      logic             favored;
      logic             bank_free;
      logic             dir;
      bank      = bank_index(cas_cand[c].daddr);
      favored   = cas_cand[c].prio != PrioNormal;
      bank_free = !cand_i.urgent_bank[bank] || favored;

      unique case (cas_op[c])
        QopRead: begin
          cas_ok[c] = !write_pick && ready_i.rd[bank] && bank_free && !held[cas_cand[c].daddr.rank];
          dir = 1'b1;
        end
        QopRmw: begin
          cas_ok[c] = (credit_q != '0) &&
                      (from_wdb[c] ||
                       (ready_i.rd[bank] && bank_free && !held[cas_cand[c].daddr.rank]));
          dir = !write_pick;
        end
        QopWrite: begin
          cas_ok[c] = write_pick && ready_i.wr[bank] && bank_free &&
                      !held[cas_cand[c].daddr.rank] &&
                      (!cand_i.urgent_rd[cas_cand[c].daddr.rank] || favored);
          dir = 1'b1;
        end
        default: begin
          cas_ok[c] = 1'b1;
          dir       = !write_pick;
        end
      endcase
      cas_ok[c] = cas_ok[c] && cas_cand[c].valid && !stop;

      // A forward costs no rank switch
      cas_key[c] = {
        dir,
        cas_cand[c].prio,
        (cas_op[c] == QopFwd) || from_wdb[c] || rank_pref(
          cas_cand[c].prio, cas_cand[c].daddr.rank, cur_rank_q, switch_due_q
        ),
        cas_cand[c].age
      };

      // Command with its return tag
      cas_cmd[c] = '0;
      cas_cmd[c].valid = 1'b1;
      cas_cmd[c].daddr = cas_cand[c].daddr;
      cas_cmd[c].tag.port = cas_cand[c].port;
      unique case (cas_op[c])
        QopRead: begin
          cas_cmd[c].kind = CasRd;
          cas_cmd[c].ap       = (policy_q[cas_cand[c].daddr.rank] == PageClosed) &&
                                !cand_i.hit_shared[bank];
          cas_cmd[c].tag.dst = cas_cand[c].scrub ? DstScrub : DstPort;
          cas_cmd[c].tag.slot = cas_cand[c].slot;
        end
        QopRmw: begin
          cas_cmd[c].kind          = from_wdb[c] ? CasFwd : CasRd;
          cas_cmd[c].tag.dst       = DstMerge;
          cas_cmd[c].tag.writeback = cas_cand[c].scrub;
          cas_cmd[c].tag.widx      = cas_cand[c].idx;
          cas_cmd[c].source        = cas_cand[c].widx;
        end
        QopWrite: begin
          cas_cmd[c].kind = CasWr;
          cas_cmd[c].ap       = (policy_q[cas_cand[c].daddr.rank] == PageClosed) &&
                                !cand_i.hit_shared[bank];
          cas_cmd[c].tag.dst = DstPort;
          cas_cmd[c].tag.widx = cas_cand[c].idx;
        end
        default: begin
          cas_cmd[c].kind     = CasFwd;
          cas_cmd[c].tag.dst  = DstPort;
          cas_cmd[c].tag.slot = cas_cand[c].slot;
          cas_cmd[c].tag.widx = cas_cand[c].widx;
          cas_cmd[c].source   = cas_cand[c].widx;
        end
      endcase
    end
  end

  opd_sched_pick #(
      .Num (NumCas),
      .KeyW(CasKeyW)
  ) u_pick_cas (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .ok_i  (cas_ok),
      .key_i (cas_key),
      .sel_o (cas_sel)
  );

  opd_cas_t             cas_pick;
  opd_qop_e             cas_pick_op;
  logic     [QIdxW-1:0] cas_pick_idx;
  logic     [QIdxW-1:0] cas_pick_widx;
  logic                 cas_pick_fresh;
  logic                 cas_cancel;

  always_comb begin
    cas_pick       = '0;
    cas_pick_op    = QopNone;
    cas_pick_idx   = '0;
    cas_pick_widx  = '0;
    cas_pick_fresh = 1'b0;
    for (int c = 0; c < NumCas; c++) begin
      if (cas_sel[c]) begin
        cas_pick |= cas_cmd[c];
        cas_pick_op = opd_qop_e'(cas_pick_op | cas_op[c]);
        cas_pick_idx |= cas_cand[c].idx;
        cas_pick_widx |= cas_cand[c].widx;
        cas_pick_fresh |= cas_cand[c].fresh && (cas_op[c] == QopRead);
      end
    end
  end

  // The fresh read's CAM runs beside this stage and may withdraw its CAS
  assign cas_cancel = cas_pick_fresh && cand_i.cancel;

  // The write queue updates its entries from one-hot copies of the pick.
  // Each candidate decodes its own index from the candidate register, and
  // only the select gates it, so no encoded index reaches the entries. A
  // cancel withdraws a read only, so these bits need no cancel term.
  logic [WrqDepth-1:0] wr_hot;
  logic [WrqDepth-1:0] rmw_hot;
  logic [WrqDepth-1:0] src_hot;

  always_comb begin
    wr_hot  = '0;
    rmw_hot = '0;
    src_hot = '0;
    for (int group = 0; group < BuiltGroups; group++) begin
      int unsigned rmw;
      int unsigned wr;
      rmw = BuiltGroups + group;
      wr  = 2 * BuiltGroups + group;
      for (int j = 0; j < WrqDepth; j++) begin
        wr_hot[j] |= cas_sel[wr] && (cas_cand[wr].idx == QIdxW'(j));
        rmw_hot[j] |= cas_sel[rmw] && (cas_cand[rmw].idx == QIdxW'(j));
        src_hot[j] |= cas_sel[rmw] && from_wdb[rmw] && (cas_cand[rmw].widx == QIdxW'(j));
      end
    end
  end

  // ===========================================================================
  // ACT and PRE candidates
  // ===========================================================================

  opd_qcand_t [ NumMiss-1:0]               miss_cand;
  logic       [ NumMiss-1:0]               miss_rd;
  logic       [ NumMiss-1:0]               act_ok;
  logic       [ NumMiss-1:0]               act_yield;
  logic       [ NumMiss-1:0]               pre_ok;
  logic       [ NumMiss-1:0][MissKeyW-1:0] miss_key;
  logic       [ NumMiss-1:0]               act_sel;
  logic       [ NumMiss-1:0]               pre_sel;

  // Banks that a DRAM CAS of this bundle may use. A PRE avoids all of them,
  // which keeps the CAS pick off the PRE path at the cost of an occasional
  // late PRE.
  logic       [NumBanks-1:0]               cas_banks;

  always_comb begin
    cas_banks = '0;
    for (int c = 0; c < NumCas; c++) begin
      if (cas_ok[c] && (cas_op[c] != QopFwd) && !from_wdb[c]) begin
        cas_banks[bank_index(cas_cand[c].daddr)] = 1'b1;
      end
    end
  end

  // Row guards per miss class and bank. A hit of the miss's own direction
  // holds its row against misses of its class or lower, because each takes
  // one CAS slot. A hit of the other direction holds it against every miss
  // while the mode serves that direction, and otherwise against misses of a
  // lower class. The vectors are formed from registers and the mode copy
  // alone, so a candidate only indexes them.
  logic [3:0][BuiltBanks-1:0] guard_rd;
  logic [3:0][BuiltBanks-1:0] guard_wr;

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      for (int b = 0; b < BuiltBanks; b++) begin
        logic rd_at;
        logic rd_above;
        logic wr_at;
        logic wr_above;
        rd_at    = cand_i.hit_rd[b] && (cand_i.hit_rd_prio[b] >= 2'(c));
        rd_above = cand_i.hit_rd[b] && (cand_i.hit_rd_prio[b] > 2'(c));
        wr_at    = cand_i.hit_wr[b] && (cand_i.hit_wr_prio[b] >= 2'(c));
        wr_above = cand_i.hit_wr[b] && (cand_i.hit_wr_prio[b] > 2'(c));
        guard_rd[c][b] = rd_at || (write_miss_q ? cand_i.hit_wr[b] : wr_above);
        guard_wr[c][b] = wr_at || (write_miss_q ? rd_above : cand_i.hit_rd[b]);
      end
    end
  end

  // Restraint per miss class and bank. A miss of the direction not in use
  // neither opens nor closes a row in a bank where a miss of the mode's own
  // direction of its class or above waits, because that miss would close the
  // row again before its CAS. Each vector holds the misses of the other
  // direction, and the mode is applied per candidate, which keeps
  // write_miss_q off these vectors.
  logic [3:0][BuiltBanks-1:0] restrain_rd;
  logic [3:0][BuiltBanks-1:0] restrain_wr;

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      for (int b = 0; b < BuiltBanks; b++) begin
        restrain_rd[c][b] = cand_i.miss_wr_bank[b] && (cand_i.miss_wr_prio[b] >= 2'(c));
        restrain_wr[c][b] = cand_i.miss_rd_bank[b] && (cand_i.miss_rd_prio[b] >= 2'(c));
      end
    end
  end

  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      for (int g = 0; g < NumBg; g++) begin
        miss_cand[r*NumBg+g]             = cand_i.rd_miss[r][g];
        miss_rd[r*NumBg+g]               = 1'b1;
        miss_cand[BuiltGroups+r*NumBg+g] = cand_i.wq_miss[r][g];
        miss_rd[BuiltGroups+r*NumBg+g]   = cand_i.wq_miss[r][g].rmw;
      end
    end

    // Of a read and a write miss of one group in one bank, the miss of the
    // direction not in use leaves the bank to the other while that one's
    // class is at least its own. The pair is compared directly because the
    // bank restraint does not yet count a read written in the last cycle. A
    // write slot keeps the read miss out of that bank.
    act_yield = '0;
    for (int group = 0; group < BuiltGroups; group++) begin
      int unsigned rd;
      int unsigned wr;
      rd = group;
      wr = BuiltGroups + group;
      if (miss_cand[rd].valid && miss_cand[wr].valid && !miss_cand[wr].rmw &&
          (miss_cand[rd].daddr.ba == miss_cand[wr].daddr.ba)) begin
        if (write_miss_q) begin
          act_yield[rd] = slot_q || (miss_cand[wr].prio >= miss_cand[rd].prio);
        end else begin
          act_yield[wr] = miss_cand[rd].prio >= miss_cand[wr].prio;
        end
      end
    end

    for (int m = 0; m < NumMiss; m++) begin
      logic [BankW-1:0] bank;
      logic [BankW-1:0] place;
      logic [RankW-1:0] rank;
      logic             favored;
      logic             idle_dir;
      logic             guarded;
      logic             restrained;
      logic             dir_ok;
      logic             common;
      bank = bank_index(miss_cand[m].daddr);
      // Bank by the candidate's own group, which keeps the guard lookup narrow
      place = BankW'((m % BuiltGroups) * BanksPerBg) + BankW'(miss_cand[m].daddr.ba);
      rank = miss_cand[m].daddr.rank;
      favored = miss_cand[m].prio != PrioNormal;
      idle_dir = miss_rd[m] == write_miss_q;
      guarded = miss_rd[m] ? guard_rd[miss_cand[m].prio][place] :
                             guard_wr[miss_cand[m].prio][place];
      restrained = miss_rd[m] ? restrain_rd[miss_cand[m].prio][place] :
                                restrain_wr[miss_cand[m].prio][place];
      common = miss_cand[m].valid && !stop && !held[rank];

      // Direction rules, shared by the ACT and the PRE. A miss of the
      // direction not in use opens no row in a bank with queued urgent work
      // unless it is of the urgent class itself.
      dir_ok = !(idle_dir && (restrained || (!miss_cand[m].prio[0] && cand_i.urgent_bank[place])))
               && !act_yield[m];

      // No other ACT takes a tFAW slot ahead of an urgent read's ACT
      act_ok[m] = common && !fenced_q[rank] && ready_i.act[bank] &&
                  (!cand_i.urgent_act[rank] || favored) && dir_ok;

      // A row is closed only for a miss that may open its own row next. The
      // miss flag of a candidate can lag the ACT of the previous bundle by a
      // cycle, so the open-row table is checked here as well, and a short
      // tRAS never lets that stale flag close the row it just opened.
      pre_ok[m] = common && ready_i.pre[bank] && !cas_banks[bank] && rows_i.open[bank] &&
                  (rows_i.row[bank] != miss_cand[m].daddr.row) && !guarded && dir_ok;

      miss_key[m] = {miss_cand[m].prio, miss_rd[m] ^ write_miss_q, miss_cand[m].age};
    end
  end

  opd_sched_pick #(
      .Num (NumMiss),
      .KeyW(MissKeyW)
  ) u_pick_act (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .ok_i  (act_ok),
      .key_i (miss_key),
      .sel_o (act_sel)
  );

  opd_sched_pick #(
      .Num (NumMiss),
      .KeyW(MissKeyW)
  ) u_pick_pre (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .ok_i  (pre_ok),
      .key_i (miss_key),
      .sel_o (pre_sel)
  );

  opd_act_t   act_pick;
  opd_daddr_t pre_daddr;
  logic       pre_valid;

  always_comb begin
    act_pick  = '0;
    pre_daddr = '0;
    for (int m = 0; m < NumMiss; m++) begin
      if (act_sel[m]) begin
        act_pick.valid = 1'b1;
        act_pick.daddr |= miss_cand[m].daddr;
      end
      if (pre_sel[m]) begin
        pre_daddr |= miss_cand[m].daddr;
      end
    end
  end

  // The select of a PRE exists whenever one is eligible, so the valid is
  // taken ahead of the pick tree
  assign pre_valid = |pre_ok;

  // ===========================================================================
  // Page timer
  // ===========================================================================

  logic [BuiltBanks-1:0][IdleW-1:0] idle_q;
  logic [BuiltBanks-1:0]            expired_q;
  logic [BuiltBanks-1:0]            expired_free;
  logic [BuiltBanks-1:0]            timer_lowest;
  logic [     BankW-1:0]            timer_bank_q;
  logic                             timer_pending_q;
  logic                             timer_valid;

  // The bank to close is chosen a cycle ahead from registered state, so only
  // its readiness and the CAS of this bundle are checked here.
  assign expired_free = expired_q & ~cand_i.hit_any[BuiltBanks-1:0];
  assign timer_lowest = expired_free & ~(expired_free - BuiltBanks'(1));

  assign timer_valid = timer_pending_q && ready_i.pre[timer_bank_q] && !stop &&
                       !held[timer_bank_q[BankW-1-:RankW]] && !cas_banks[timer_bank_q];

  // ===========================================================================
  // Maintenance slot
  // ===========================================================================

  // Each command reads one field of the readiness and no MRS opcode
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic mcmd_ready(opd_mcmd_t cmd, opd_ready_t ready);
    logic ok;
    unique case (cmd.cmd)
      McPre:          ok = ready.pre[{cmd.rank, cmd.bg, cmd.ba}];
      McPrea:         ok = ready.prea[cmd.rank];
      McRef:          ok = ready.refresh[cmd.rank];
      McMrs:          ok = ready.mrs[cmd.rank];
      McZqcs, McZqcl: ok = ready.zq[cmd.rank];
      McPde:          ok = ready.pde[cmd.rank];
      McPdx:          ok = ready.pdx[cmd.rank];
      McSre:          ok = ready.sre[cmd.rank];
      McSrx:          ok = ready.srx[cmd.rank];
      default:        ok = 1'b0;
    endcase
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic      [NumMntSrc-1:0] mnt_ok;
  logic      [NumMntSrc-1:0] mnt_gnt;
  opd_mcmd_t                 mc_pick;

  always_comb begin
    for (int s = 0; s < NumMntSrc; s++) begin
      mnt_ok[s] = !init_busy_i && !upd_hold_i && mcmd_ready(mnt_req_i[s], ready_i);
    end

    mnt_gnt = '0;
    mc_pick = '0;
    if (init_busy_i) begin
      mc_pick = init_cmd_i;
    end else if (replay_busy_i) begin
      mc_pick = '0;
    end else if (mnt_ok[1]) begin
      mnt_gnt[1] = 1'b1;
      mc_pick    = mnt_req_i[1];
    end else if (mnt_ok[0]) begin
      mnt_gnt[0] = 1'b1;
      mc_pick    = mnt_req_i[0];
    end else if (pre_valid) begin
      mc_pick.cmd  = McPre;
      mc_pick.rank = pre_daddr.rank;
      mc_pick.bg   = pre_daddr.bg;
      mc_pick.ba   = pre_daddr.ba;
    end else if (timer_valid) begin
      mc_pick.cmd                            = McPre;
      {mc_pick.rank, mc_pick.bg, mc_pick.ba} = timer_bank_q;
    end
  end

  assign mnt_gnt_o = mnt_gnt;

  // ===========================================================================
  // Pick decode
  // ===========================================================================

  // The timing checker takes its bank and rank strobes from this copy of the
  // pick. Every candidate but the forward belongs to one rank and bank group
  // by its place, so only its bank address within the group is decoded, and
  // none of these bits is formed from the encoded address of the pick. The
  // rank commands of the maintenance slot never wait for the PRE pick, which
  // only sets a bank strobe. cas_hot and miss_hot fill only their own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  opd_pick_hot_t cas_hot;
  opd_pick_hot_t miss_hot;
  /* verilator lint_on UNUSEDSIGNAL */
  opd_pick_hot_t mc_hot;

  always_comb begin
    cas_hot  = '0;
    miss_hot = '0;
    for (int r = 0; r < Ranks; r++) begin
      for (int g = 0; g < NumBg; g++) begin
        int unsigned group;
        logic        rd_sel;
        logic        rmw_sel;
        logic        wr_sel;
        group   = r * NumBg + g;
        rd_sel  = cas_sel[group];
        rmw_sel = cas_sel[BuiltGroups+group] && !from_wdb[BuiltGroups+group];
        wr_sel  = cas_sel[2*BuiltGroups+group];

        for (int a = 0; a < BanksPerBg; a++) begin
          logic [BankW-1:0] bank;
          bank = BankW'(group * BanksPerBg + a);
          cas_hot.rd[bank] = (rd_sel && (cas_cand[group].daddr.ba == BaW'(a))) ||
                             (rmw_sel && (cas_cand[BuiltGroups+group].daddr.ba == BaW'(a)));
          cas_hot.wr[bank] = wr_sel && (cas_cand[2*BuiltGroups+group].daddr.ba == BaW'(a));
          miss_hot.act[bank] = (act_sel[group] && (miss_cand[group].daddr.ba == BaW'(a))) ||
              (act_sel[BuiltGroups+group] && (miss_cand[BuiltGroups+group].daddr.ba == BaW'(a)));
          miss_hot.pre[bank] = (pre_sel[group] && (miss_cand[group].daddr.ba == BaW'(a))) ||
              (pre_sel[BuiltGroups+group] && (miss_cand[BuiltGroups+group].daddr.ba == BaW'(a)));
        end

        cas_hot.rd_rank[r] |= rd_sel || rmw_sel;
        cas_hot.wr_rank[r] |= wr_sel;
        miss_hot.act_rank[r] |= act_sel[group] || act_sel[BuiltGroups+group];
      end
    end

    mc_hot = '0;
    if (init_busy_i) begin
      mc_hot = mcmd_hot(init_cmd_i);
    end else if (replay_busy_i) begin
      mc_hot = '0;
    end else if (mnt_ok[1]) begin
      mc_hot = mcmd_hot(mnt_req_i[1]);
    end else if (mnt_ok[0]) begin
      mc_hot = mcmd_hot(mnt_req_i[0]);
    end else if (timer_valid && !pre_valid) begin
      mc_hot.pre[timer_bank_q] = 1'b1;
    end
  end

  // ===========================================================================
  // Bundle
  // ===========================================================================

  always_comb begin
    pick_o           = '0;
    pick_o.mc        = mc_pick;
    ctl_o            = '0;
    ctl_o.write_mode = write_ctl_q;
    pick_hot_o       = mc_hot;
    if (replay_busy_i && !init_busy_i) begin
      pick_o     = replay_bundle_i;
      pick_hot_o = bundle_hot(replay_bundle_i);
    end else if (!init_busy_i) begin
      pick_o.act          = act_pick;
      pick_hot_o.act      = miss_hot.act;
      pick_hot_o.act_rank = miss_hot.act_rank;
      if (mnt_gnt == '0) begin
        pick_hot_o.pre |= miss_hot.pre;
      end
      if (!cas_cancel) begin
        pick_hot_o.rd      = cas_hot.rd;
        pick_hot_o.rd_rank = cas_hot.rd_rank;
        pick_hot_o.wr      = cas_hot.wr;
        pick_hot_o.wr_rank = cas_hot.wr_rank;
      end
      ctl_o.wr_hot  = wr_hot;
      ctl_o.rmw_hot = rmw_hot;
      ctl_o.src_hot = src_hot;
      if (cas_pick.valid && !cas_cancel) begin
        pick_o.cas = cas_pick;
        ctl_o.op = cas_pick_op;
        ctl_o.rq_idx = cas_pick_idx;
        ctl_o.wq_idx = ((cas_pick_op == QopFwd) || (cas_pick_op == QopRead)) ? cas_pick_widx :
                                                                                cas_pick_idx;
      end
    end
    ctl_o.rd_hot = pick_hot_o.rd;
  end

  // ===========================================================================
  // State
  // ===========================================================================

  logic                 dram_cas;
  logic                 own_dir_cas;
  logic [DataWaitW-1:0] busy_q;
  logic                 data_idle;

  assign dram_cas    = pick_o.cas.valid && (pick_o.cas.kind != CasFwd);
  assign own_dir_cas = pick_o.cas.valid && ((pick_o.cas.kind == CasWr) == write_now);
  assign data_idle   = !replay_busy_i && !pick_o.cas.valid && (busy_q <= DataWaitW'(1));

  always_comb begin
    drain_d = drain_q;
    run_d   = run_q;
    stall_d = stall_q;
    if (write_now != write_q) begin
      drain_d = '0;
      run_d   = '0;
      stall_d = '0;
    end else begin
      if (pick_o.cas.valid && (pick_o.cas.kind == CasWr) && (drain_q != '1)) begin
        drain_d = drain_q + 1'b1;
      end
      if (pick_o.cas.valid && (pick_o.cas.kind != CasWr) && (run_q != '1)) begin
        run_d = run_q + 1'b1;
      end
      if (own_dir_cas) begin
        stall_d = '0;
      end else if (stall_q != '1) begin
        stall_d = stall_q + 1'b1;
      end
    end

    cur_rank_d = cur_rank_q;
    rank_cnt_d = rank_cnt_q;
    if (dram_cas) begin
      if (pick_o.cas.daddr.rank == cur_rank_q) begin
        rank_cnt_d = rank_cnt_q + 8'(rank_cnt_q != '1);
      end else begin
        cur_rank_d = pick_o.cas.daddr.rank;
        rank_cnt_d = 8'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q         <= 1'b0;
      drain_q         <= '0;
      run_q           <= '0;
      stall_q         <= '0;
      drain_min_q     <= 1'b0;
      drain_max_q     <= 1'b0;
      run_min_q       <= 1'b0;
      stalled_q       <= 1'b0;
      wm_high_q       <= 1'b0;
      wm_low_q        <= 1'b1;
      owed_q          <= 1'b0;
      cur_rank_q      <= '0;
      rank_cnt_q      <= '0;
      credit_q        <= CreditW'(MergeDepth);
      idle_q          <= '0;
      expired_q       <= '0;
      timer_bank_q    <= '0;
      timer_pending_q <= 1'b0;
      busy_q          <= '0;
      issue_o         <= '0;
      quiesce_ack_o   <= 1'b0;
      data_idle_o     <= 1'b0;
    end else begin
      // Mode and run lengths
      write_q     <= write_now;
      drain_q     <= drain_d;
      run_q       <= run_d;
      stall_q     <= stall_d;
      drain_min_q <= drain_d >= drain_min_cfg_q;
      drain_max_q <= drain_d >= drain_max_cfg_q;
      run_min_q   <= run_d >= drain_min_cfg_q;
      stalled_q   <= stall_d >= StallW'(StallLimit);
      wm_high_q   <= cand_i.wr_pending >= (QIdxW + 1)'(wr_hi_wm_q);
      wm_low_q    <= cand_i.wr_pending <= (QIdxW + 1)'(wr_lo_wm_q);

      // Reads owed after a drain cut short
      if (write_q && !write_now && leave_by_max) begin
        owed_q <= 1'b1;
      end else if (!cand_i.rd_any || (pick_o.cas.valid && (pick_o.cas.kind != CasWr))) begin
        owed_q <= 1'b0;
      end

      // Rank run
      cur_rank_q <= cur_rank_d;
      rank_cnt_q <= rank_cnt_d;
      switch_due_q <= two_ranks_q && (rank_run_q != '0) && (rank_cnt_d >= rank_run_q);

      // RMW credit
      credit_q <= credit_q + CreditW'(merge_pop_i) - CreditW'(ctl_o.op == QopRmw);

      // Bank idle time for the page timer
      for (int b = 0; b < BuiltBanks; b++) begin
        if ((dram_cas && (bank_index(
                pick_o.cas.daddr
            ) == BankW'(b))) || (pick_o.act.valid && (bank_index(
                pick_o.act.daddr
            ) == BankW'(b))) || !rows_i.open[b]) begin
          idle_q[b] <= '0;
        end else if (idle_q[b] != '1) begin
          idle_q[b] <= idle_q[b] + 1'b1;
        end
        expired_q[b] <= rows_i.open[b] && (idle_q[b] >= page_timer_q) &&
                        (policy_q[b / BanksPerRank] == PageTimer);
      end
      timer_pending_q <= |expired_free;
      timer_bank_q    <= BankW'(onehot_index(RdqDepth'(timer_lowest)));

      // Data transfers in flight
      if (pick_o.cas.valid) begin
        busy_q <= data_wait_q;
      end else if (busy_q != '0) begin
        busy_q <= busy_q - 1'b1;
      end
      quiesce_ack_o <= quiesce_req_i && data_idle;
      data_idle_o <= data_idle;

      issue_o <= pick_o;
    end
  end

  // No command in the issue register, so none on its way to the DFI
  assign cmd_quiet_o = !issue_o.cas.valid && !issue_o.act.valid && (issue_o.mc.cmd == McNone);

  // ===========================================================================
  // Size check
  // ===========================================================================

  if (Ranks < 1 || Ranks > MaxRanks) begin : g_bad_ranks
    $fatal(1, "opd_scheduler: Ranks %0d outside 1 to %0d", Ranks, MaxRanks);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [BankW-1:0] a_cas_bank;
  logic [BankW-1:0] a_act_bank;
  logic [BankW-1:0] a_pre_bank;
  logic             a_cas_dram;
  logic             a_pre_valid;

  assign a_cas_bank  = bank_index(pick_o.cas.daddr);
  assign a_act_bank  = bank_index(pick_o.act.daddr);
  assign a_pre_bank  = {pick_o.mc.rank, pick_o.mc.bg, pick_o.mc.ba};
  assign a_cas_dram  = pick_o.cas.valid && (pick_o.cas.kind != CasFwd);
  assign a_pre_valid = pick_o.mc.cmd == McPre;

  a_cas_act_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_cas_dram && pick_o.act.valid |-> (a_cas_bank != a_act_bank));

  a_cas_pre_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_cas_dram && a_pre_valid |-> (a_cas_bank != a_pre_bank));

  a_act_pre_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_o.act.valid && a_pre_valid |-> (a_act_bank != a_pre_bank));

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditW'(MergeDepth));

  a_rmw_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctl_o.op == QopRmw) |-> (credit_q != '0));

  a_credit_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_pop_i && (ctl_o.op != QopRmw) |-> (credit_q < CreditW'(MergeDepth)));

  a_init_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_busy_i |-> !pick_o.cas.valid && !pick_o.act.valid && (mnt_gnt_o == '0));

  a_quiesce_stops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quiesce_req_i && !init_busy_i |-> !pick_o.cas.valid && !pick_o.act.valid &&
                      ((pick_o.mc.cmd != McPre) || (mnt_gnt_o != '0)));

  a_update_holds_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_hold_i && !init_busy_i && !replay_busy_i
    |-> !pick_o.cas.valid && !pick_o.act.valid && (pick_o.mc.cmd == McNone) && (mnt_gnt_o == '0));

  // Recovery replays lost commands to ranks that maintenance holds. The PREA
  // of the maintenance sequence follows them, replayed from the lost range or
  // issued after the recovery, so the rank is closed again before its REF.
  a_held_rank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_o.cas.valid && (pick_o.cas.kind != CasFwd) && !replay_busy_i
    |-> !held[pick_o.cas.daddr.rank]);

  a_held_rank_act :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_o.act.valid && !replay_busy_i |-> !held[pick_o.act.daddr.rank]);

  a_fenced_rank_act :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_o.act.valid && !replay_busy_i |-> !fenced_q[pick_o.act.daddr.rank]);

  a_pre_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pre_valid == (|pre_sel));

  a_cancel_applied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cas_cancel |-> !pick_o.cas.valid);

  a_mode_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (write_pick_q == write_q) && (write_miss_q == write_q) && (write_ctl_q == write_q));

  a_gnt_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(mnt_gnt_o));

  // The one-hot pick relies on every candidate sitting at its own group
  for (genvar c = 0; c < NumCas - 1; c++) begin : g_cas_place
    a_cas_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cas_cand[c].valid |-> ({cas_cand[c].daddr.rank, cas_cand[c].daddr.bg} ==
                             (RankW + BgW)'(c % BuiltGroups)));
  end

  for (genvar m = 0; m < NumMiss; m++) begin : g_miss_place
    a_miss_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      miss_cand[m].valid |-> ({miss_cand[m].daddr.rank, miss_cand[m].daddr.bg} ==
                              (RankW + BgW)'(m % BuiltGroups)));
  end

  // Row guard, stated by the mode rather than by the miss direction
  for (genvar m = 0; m < NumMiss; m++) begin : g_miss_rules
    logic      [BankW-1:0] a_bank;
    logic                  a_own_mode;
    logic                  a_cur_hit;
    logic                  a_oth_hit;
    opd_prio_e             a_cur_prio;
    opd_prio_e             a_oth_prio;
    opd_prio_e             a_prio;
    logic                  a_wait;
    opd_prio_e             a_wait_prio;

    assign a_bank      = bank_index(miss_cand[m].daddr);
    assign a_own_mode  = miss_rd[m] != write_miss_q;
    assign a_cur_hit   = write_miss_q ? cand_i.hit_wr[a_bank] : cand_i.hit_rd[a_bank];
    assign a_oth_hit   = write_miss_q ? cand_i.hit_rd[a_bank] : cand_i.hit_wr[a_bank];
    assign a_cur_prio  = write_miss_q ? cand_i.hit_wr_prio[a_bank] : cand_i.hit_rd_prio[a_bank];
    assign a_oth_prio  = write_miss_q ? cand_i.hit_rd_prio[a_bank] : cand_i.hit_wr_prio[a_bank];
    assign a_prio      = miss_cand[m].prio;
    assign a_wait      = write_miss_q ? cand_i.miss_wr_bank[a_bank] : cand_i.miss_rd_bank[a_bank];
    assign a_wait_prio = write_miss_q ? cand_i.miss_wr_prio[a_bank] : cand_i.miss_rd_prio[a_bank];

    a_pre_own_mode :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pre_ok[m] && a_own_mode |-> !(a_cur_hit && (a_cur_prio >= a_prio)) &&
                                  !(a_oth_hit && (a_oth_prio > a_prio)));

    a_pre_idle_mode :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pre_ok[m] && !a_own_mode |-> !a_cur_hit && !(a_oth_hit && (a_oth_prio >= a_prio)));

    a_act_urgent_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      act_sel[m] && !a_own_mode && !a_prio[0] |-> !cand_i.urgent_bank[a_bank]);

    a_pre_urgent_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pre_sel[m] && !a_own_mode && !a_prio[0] |-> !cand_i.urgent_bank[a_bank]);

    // No row opened or closed under a waiting miss of the mode's direction
    a_act_restrained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      act_sel[m] && !a_own_mode |-> !(a_wait && (a_wait_prio >= a_prio)));

    a_pre_restrained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pre_sel[m] && !a_own_mode |-> !(a_wait && (a_wait_prio >= a_prio)));
  end

  // Read and write miss of one group in one bank
  for (genvar g = 0; g < BuiltGroups; g++) begin : g_miss_pairs
    logic a_pair;

    assign a_pair = miss_cand[g].valid && miss_cand[BuiltGroups+g].valid &&
                    !miss_cand[BuiltGroups+g].rmw &&
                    (miss_cand[g].daddr.ba == miss_cand[BuiltGroups+g].daddr.ba);

    a_slot_no_read_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_q && a_pair |-> !act_sel[g] && !pre_sel[g]);

    a_read_yields :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_miss_q && a_pair && (act_sel[g] || pre_sel[g])
      |-> miss_cand[BuiltGroups+g].prio < miss_cand[g].prio);

    a_write_yields :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !write_miss_q && a_pair && (act_sel[BuiltGroups+g] || pre_sel[BuiltGroups+g])
      |-> miss_cand[g].prio < miss_cand[BuiltGroups+g].prio);
  end
`endif

endmodule
