// =============================================================================
// opd_rd_queue.sv : read queue entries and read candidates
// =============================================================================

module opd_rd_queue
  import opd_pkg::*;
#(
    // At most RdqDepth, smaller only in the formal proofs
    parameter int unsigned Depth = RdqDepth,
    // Ranks whose candidate groups are built, below MaxRanks only in layout
    parameter int unsigned Ranks = MaxRanks
) (
    input logic clk_i,
    // The assertions use the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Aging thresholds indexed by opd_age_cls_e
    input logic [3:0][AgeW-1:0] age_thr_i,
    input logic [3:0]           urgent_first_i,

    // Insertion
    input  logic                  ins_valid_i,
    input  opd_rq_ins_t           ins_i,
    input  opd_rd_lend_t [NumPorts-1:0] lend_i,
    input  logic                  ins_hit_i,
    input  logic                  ins_hit_fill_i,
    output logic        [QIdxW:0] free_o,

    // Read written in the previous cycle and its CAM result
    output logic                 pend_valid_o,
    output opd_cls_e             pend_cls_o,
    output logic                 pend_rar_o,
    input  logic                 cam_fwd_i,
    input  logic     [QIdxW-1:0] cam_fwd_idx_i,
    input  logic                 cam_fwd_ready_i,

    // Write-after-read probe for the write written in the previous cycle
    input  logic                   wprobe_valid_i,
    input  opd_daddr_t             wprobe_daddr_i,
    output logic                   war_valid_o,
    output logic       [QIdxW-1:0] war_idx_o,

    // Write chain of a read promoted after its forward probe
    output opd_widx_t              chain_lend_o,

    // Bank readiness and pick of this cycle. Rank readiness and the write
    // entry and mode of the pick are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input opd_ready_t     ready_i,
    input opd_bundle_t    pick_i,
    input opd_sched_ctl_t ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input opd_widx_t      merge_done_i,

    // Write-queue allocation, checked against forward sources
    input logic             wq_alloc_valid_i,
    input logic [QIdxW-1:0] wq_alloc_idx_i,

    // Candidates
    output opd_qcand_grp_t cas_o,
    output opd_qcand_grp_t miss_o,
    output opd_qcand_t     fwd_o,

    // Summary
    output logic                     any_o,
    output opd_prio_e                prio_o,
    output logic      [NumBanks-1:0] urgent_bank_o,
    output logic      [MaxRanks-1:0] urgent_act_o,
    output logic      [MaxRanks-1:0] urgent_rd_o,
    output logic      [NumBanks-1:0] hit_one_o,
    output logic      [NumBanks-1:0] hit_two_o,
    output logic      [NumBanks-1:0] hit_elig_o,
    output opd_prio_e [NumBanks-1:0] hit_prio_o,

    // Rank activity
    output logic [MaxRanks-1:0] rank_busy_o,
    output logic                urgent_any_o
);

  // ===========================================================================
  // Entry state
  // ===========================================================================

  // Flags are vectors over the entries, fields are arrays
  logic         [  Depth-1:0] valid_q;
  logic         [  Depth-1:0] hit_q;
  logic         [  Depth-1:0] prep_q;
  logic         [  Depth-1:0] fwd_q;
  logic         [  Depth-1:0] fwd_ready_q;
  logic         [  Depth-1:0] rar_q;
  logic         [  Depth-1:0] newest_q;
  logic         [  Depth-1:0] lent_q;
  logic         [  Depth-1:0] aged_q;
  logic         [  Depth-1:0] chain_sent_q;
  logic         [  Depth-1:0] rar_sent_q;
  opd_daddr_t                 daddr_q      [Depth];
  opd_cls_e                   cls_q        [Depth];
  logic         [  PortW-1:0] port_q       [Depth];
  logic         [RobIdxW-1:0] slot_q       [Depth];
  logic         [PortIdW-1:0] tid_q        [Depth];
  logic         [  QIdxW-1:0] fwd_idx_q    [Depth];
  logic         [  QIdxW-1:0] rar_idx_q    [Depth];
  logic         [   AgeW-1:0] age_q        [Depth];
  opd_age_cls_e               age_cls_q    [Depth];

  logic                       pend_valid_q;
  opd_rd_lend_t [NumPorts-1:0] lend_q;
  logic         [  QIdxW-1:0] pend_idx_q;
  logic         [   AgeW-1:0] pend_age_q;
  opd_cls_e                   pend_cls_q;
  logic         [  Depth-1:0] pend_line_q;
  logic         [    QIdxW:0] free_q;

  localparam int unsigned BuiltGroups = Ranks * NumBg;

  logic         [  QIdxW-1:0] ins_idx;
  logic         [  Depth-1:0] pend_vec;
  logic                       picked;
  logic         [  Depth-1:0] picked_vec;
  logic         [  Depth-1:0] pend_older;
  logic         [  Depth-1:0] age_heir;
  logic         [  Depth-1:0] moved;

  assign ins_idx    = first_free(valid_q);
  assign pend_vec   = pend_valid_q ? (Depth'(1) << pend_idx_q) : '0;
  assign picked     = (ctl_i.op == QopRead) || (ctl_i.op == QopFwd);
  assign picked_vec = picked ? (Depth'(1) << ctl_i.rq_idx) : '0;

  // ===========================================================================
  // CAM of the pending read
  // ===========================================================================

  // The line compare runs in the insertion cycle against the address being
  // written, and the CAM cycle only masks the registered result. Entry
  // addresses change only at insertion, so the result is still exact.
  logic [Depth-1:0] ins_line;
  logic [Depth-1:0] rar_match;
  logic [Depth-1:0] rar_newest;
  logic             rar_set;
  logic             pend_urgent;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      ins_line[i]  = same_line(daddr_q[i], ins_i.daddr);
      rar_match[i] = pend_valid_q && valid_q[i] && !fwd_q[i] && !pend_vec[i] && pend_line_q[i];
    end
  end

  // The newest match is one-hot, so the pick of this cycle is compared with
  // its index rather than masked across the queue
  logic [QIdxW-1:0] rar_newest_idx;

  assign rar_newest     = rar_match & newest_q;
  assign rar_newest_idx = onehot_index(rar_newest);
  assign pend_rar_o     = |rar_match;
  assign rar_set        = pend_valid_q && !cam_fwd_i && (|rar_newest) &&
                          !(picked && (rar_newest_idx == ctl_i.rq_idx));
  assign pend_urgent  = pend_valid_q && !cam_fwd_i && (pend_cls_q == ClsUrgent);

  assign pend_valid_o = pend_valid_q;
  assign pend_cls_o   = pend_cls_q;

  // ===========================================================================
  // Probe of the pending write
  // ===========================================================================

  // A read written in the same cycle as the write counts as the younger one.
  // The match is one-hot, so a read picked in this cycle is dropped by its
  // index at the end.
  logic [Depth-1:0] war_match;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      war_match[i] = wprobe_valid_i && valid_q[i] && !fwd_q[i] && newest_q[i] &&
                     !pend_vec[i] && same_line(daddr_q[i], wprobe_daddr_i);
    end
  end

  assign war_idx_o   = onehot_index(war_match);
  assign war_valid_o = (|war_match) && !(picked && (war_idx_o == ctl_i.rq_idx));

  // ===========================================================================
  // Late lend
  // ===========================================================================

  // A read promoted after its CAM result lends the class to the write chain
  // that it forwards from, one entry per cycle
  logic [Depth-1:0] chain_owed;
  logic [QIdxW-1:0] chain_sel;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      chain_owed[i] = valid_q[i] && lent_q[i] && (cls_q[i] != ClsUrgent) && !pend_vec[i] &&
                      fwd_q[i] && !fwd_ready_q[i] && !chain_sent_q[i];
    end
  end

  assign chain_sel = first_free(~chain_owed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_lend_o <= '0;
    end else begin
      chain_lend_o.valid <= |chain_owed;
      chain_lend_o.idx   <= fwd_idx_q[chain_sel];
    end
  end

  // A promoted read passes the class to the older read of its line that it
  // waits for, one entry per cycle. The older read can be picked in the
  // naming cycle, so the lend is dropped at its use when that entry is no
  // longer valid. Keeping the pick out of the search keeps ctl_i off this
  // path, and the slot cannot be written again before the lend is used.
  logic [Depth-1:0] rar_owed;
  logic [QIdxW-1:0] rar_sel;
  logic             rar_lend_q;
  logic [QIdxW-1:0] rar_lend_idx_q;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      rar_owed[i] = valid_q[i] && lent_q[i] && (cls_q[i] != ClsUrgent) && rar_q[i] &&
                    !rar_sent_q[i];
    end
  end

  assign rar_sel = first_free(~rar_owed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rar_lend_q     <= 1'b0;
      rar_lend_idx_q <= '0;
    end else begin
      rar_lend_q     <= |rar_owed;
      rar_lend_idx_q <= rar_idx_q[rar_sel];
    end
  end

  // ===========================================================================
  // Entry update
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      hit_q        <= '0;
      prep_q       <= '0;
      fwd_q        <= '0;
      fwd_ready_q  <= '0;
      rar_q        <= '0;
      newest_q     <= '0;
      lent_q       <= '0;
      aged_q       <= '0;
      chain_sent_q <= '0;
      rar_sent_q   <= '0;
      daddr_q      <= '{default: '0};
      cls_q        <= '{default: ClsNormal};
      port_q       <= '{default: '0};
      slot_q       <= '{default: '0};
      tid_q        <= '{default: '0};
      lend_q       <= '0;
      fwd_idx_q    <= '{default: '0};
      rar_idx_q    <= '{default: '0};
      age_q        <= '{default: '0};
      age_cls_q    <= '{default: AgeClsRead};
      pend_valid_q <= 1'b0;
      pend_idx_q   <= '0;
      pend_age_q   <= '0;
      pend_cls_q   <= ClsNormal;
      pend_line_q  <= '0;
      free_q       <= (QIdxW + 1)'(Depth);
    end else begin
      // Every entry
      for (int i = 0; i < Depth; i++) begin
        hit_q[i]  <= row_hit_next(daddr_q[i], hit_q[i], pick_i);
        prep_q[i] <= prep_q[i] || bank_touched(daddr_q[i], pick_i);
        age_q[i]  <= valid_q[i] ? (age_q[i] + AgeW'(age_q[i] != '1)) : '0;
        if (age_heir[i]) begin
          age_q[i] <= pend_age_q + AgeW'(pend_age_q != '1);
        end
        aged_q[i] <= valid_q[i] && (age_q[i] >= age_thr_i[age_cls_q[i]]);

        if (merge_done_i.valid && (merge_done_i.idx == fwd_idx_q[i])) begin
          fwd_ready_q[i] <= 1'b1;
        end
        if (picked && (rar_idx_q[i] == ctl_i.rq_idx)) begin
          rar_q[i] <= 1'b0;
        end

        // Reads of an ID entry lent the urgent class by their port
        if (valid_q[i] && (cls_q[i] != ClsScrub) && lend_q[port_q[i]].valid &&
            (lend_q[port_q[i]].tid == tid_q[i])) begin
          lent_q[i] <= 1'b1;
          if (urgent_first_i[age_cls_q[i]]) begin
            age_cls_q[i] <= AgeClsUrgent;
          end
        end

        // Older read of the line behind a promoted read
        if (rar_lend_q && (rar_lend_idx_q == QIdxW'(i)) && valid_q[i]) begin
          lent_q[i] <= 1'b1;
          if (urgent_first_i[age_cls_q[i]]) begin
            age_cls_q[i] <= AgeClsUrgent;
          end
        end

        // Older reads of the line inherit an urgent class
        if (pend_urgent && rar_match[i]) begin
          lent_q[i] <= 1'b1;
          if (urgent_first_i[age_cls_q[i]]) begin
            age_cls_q[i] <= AgeClsUrgent;
          end
        end

        // The pending read becomes the newest DRAM-bound read of its line
        if (pend_valid_q && !cam_fwd_i && rar_match[i]) begin
          newest_q[i] <= 1'b0;
        end
      end

      // CAM result
      if (pend_valid_q) begin
        fwd_q[pend_idx_q]       <= cam_fwd_i;
        fwd_idx_q[pend_idx_q]   <= cam_fwd_idx_i;
        fwd_ready_q[pend_idx_q] <= cam_fwd_ready_i;
        rar_q[pend_idx_q]       <= rar_set;
        rar_idx_q[pend_idx_q]   <= rar_newest_idx;
        newest_q[pend_idx_q]    <= !cam_fwd_i;
      end

      // Late lend sent
      if (|chain_owed) begin
        chain_sent_q[chain_sel] <= 1'b1;
      end
      if (|rar_owed) begin
        rar_sent_q[rar_sel] <= 1'b1;
      end

      // Removal at the CAS or forward pick
      if (picked) begin
        valid_q[ctl_i.rq_idx]  <= 1'b0;
        newest_q[ctl_i.rq_idx] <= 1'b0;
      end

      // Insertion
      lend_q       <= lend_i;
      pend_valid_q <= ins_valid_i;
      pend_idx_q   <= ins_idx;
      pend_age_q   <= ins_i.age;
      pend_cls_q   <= ins_i.cls;
      pend_line_q  <= ins_line;
      if (ins_valid_i) begin
        valid_q[ins_idx]     <= 1'b1;
        daddr_q[ins_idx]     <= ins_i.daddr;
        cls_q[ins_idx]       <= ins_i.cls;
        port_q[ins_idx]      <= ins_i.port;
        slot_q[ins_idx]      <= ins_i.slot;
        tid_q[ins_idx]       <= ins_i.tid;
        hit_q[ins_idx]       <= ins_hit_i;
        prep_q[ins_idx]      <= ins_hit_i;
        fwd_q[ins_idx]       <= 1'b0;
        fwd_ready_q[ins_idx] <= 1'b0;
        rar_q[ins_idx]       <= 1'b0;
        newest_q[ins_idx]    <= 1'b0;
        lent_q[ins_idx]      <= 1'b0;
        chain_sent_q[ins_idx] <= 1'b0;
        rar_sent_q[ins_idx]   <= 1'b0;
        age_q[ins_idx]       <= ins_i.age;
        aged_q[ins_idx]      <= 1'b0;
        unique case (ins_i.cls)
          ClsUrgent: age_cls_q[ins_idx] <= AgeClsUrgent;
          ClsScrub:  age_cls_q[ins_idx] <= AgeClsScrub;
          default:   age_cls_q[ins_idx] <= AgeClsRead;
        endcase
      end

      free_q <= free_q - (QIdxW + 1)'(ins_valid_i) + (QIdxW + 1)'(picked);
    end
  end

  assign free_o = free_q;

  // ===========================================================================
  // Eligibility and priority
  // ===========================================================================

  logic      [ Depth-1:0] urgent;
  logic      [ Depth-1:0] dram;
  logic      [ Depth-1:0] cas_elig;
  logic      [ Depth-1:0] miss_elig;
  logic      [ Depth-1:0] fwd_elig;
  opd_prio_e              prio      [Depth];
  logic      [GroupW-1:0] group     [Depth];
  logic      [ Depth-1:0] older     [Depth];
  logic      [ Depth-1:0] group_age [Depth];
  logic      [       0:0] no_group  [Depth];
  logic      [       2:0] cas_key   [Depth];
  logic      [       2:0] miss_key  [Depth];
  logic      [       2:0] fwd_key   [Depth];
  logic      [ Depth-1:0] built;

  logic [NumBanks-1:0] miss_ready;

  assign miss_ready = ready_i.act | ready_i.pre;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      urgent[i] = (cls_q[i] == ClsUrgent) || lent_q[i];
      prio[i] = opd_prio_e'({aged_q[i], urgent[i]});
      dram[i] = valid_q[i] && !fwd_q[i] && !pend_vec[i];
      cas_elig[i] = dram[i] && !rar_q[i] && hit_q[i];
      miss_elig[i] = dram[i] && !rar_q[i] && !hit_q[i];
      fwd_elig[i] = valid_q[i] && fwd_q[i] && fwd_ready_q[i] && !pend_vec[i];
      group[i] = {daddr_q[i].rank, daddr_q[i].bg};
      built[i] = int'(daddr_q[i].rank) < Ranks;
      no_group[i] = 1'b0;
      // Within a priority, entries whose bank is ready now come first
      cas_key[i] = {prio[i], ready_i.rd[bank_index(daddr_q[i])]};
      miss_key[i] = {prio[i], miss_ready[bank_index(daddr_q[i])]};
      fwd_key[i] = {prio[i], 1'b0};
    end
  end

  // Entries are ordered by the age of their burst, so a line that reaches the
  // queue late still goes ahead of lines of younger bursts. The pending read
  // is moved into place during its CAM cycle, when no pick can take it, which
  // keeps the age compare off the insertion path. A read of the line that
  // entered earlier but is younger is moved with it and takes its age,
  // because the pending read waits for it.
  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      pend_older[j] = valid_q[j] && !pend_vec[j] && (pend_age_q > age_q[j]);
    end
  end

  assign age_heir = (pend_valid_q && !cam_fwd_i) ? (rar_newest & pend_older) : '0;
  assign moved    = pend_vec | age_heir;

  opd_age_matrix #(
      .Depth(Depth),
      .SlotW(GroupW)
  ) u_age (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ins_valid_i    (ins_valid_i),
      .ins_idx_i      (ins_idx),
      .ins_slot_i     ({ins_i.daddr.rank, ins_i.daddr.bg}),
      .fix_i          (moved),
      .fix_older_i    (pend_older & ~age_heir),
      .slot_i         (group),
      .older_o        (older),
      .older_in_slot_o(group_age)
  );

  // ===========================================================================
  // First pick stage
  // ===========================================================================

  logic [Depth-1:0] cas_sel [BuiltGroups];
  logic [Depth-1:0] miss_sel[BuiltGroups];
  logic [Depth-1:0] fwd_sel [          1];

  opd_age_pick #(
      .Depth   (Depth),
      .NumSlots(BuiltGroups),
      .SlotW   (GroupW)
  ) u_pick_cas (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .elig_i (cas_elig & built),
      .key_i  (cas_key),
      .slot_i (group),
      .older_i(group_age),
      .sel_o  (cas_sel)
  );

  opd_age_pick #(
      .Depth   (Depth),
      .NumSlots(BuiltGroups),
      .SlotW   (GroupW)
  ) u_pick_miss (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .elig_i (miss_elig & built),
      .key_i  (miss_key),
      .slot_i (group),
      .older_i(group_age),
      .sel_o  (miss_sel)
  );

  opd_age_pick #(
      .Depth   (Depth),
      .NumSlots(1),
      .SlotW   (1)
  ) u_pick_fwd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .elig_i (fwd_elig),
      .key_i  (fwd_key),
      .slot_i (no_group),
      .older_i(older),
      .sel_o  (fwd_sel)
  );

  // ===========================================================================
  // Candidate registers
  // ===========================================================================

  opd_qcand_t entry_cand[Depth];
  opd_qcand_t group_cand[Depth];
  opd_qcand_t ins_cand;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      entry_cand[i]       = '0;
      entry_cand[i].valid = 1'b1;
      entry_cand[i].scrub = (cls_q[i] == ClsScrub);
      entry_cand[i].prio  = prio[i];
      entry_cand[i].age   = (|age_q[i][AgeW-1:AgeKeyW]) ? '1 : age_q[i][AgeKeyW-1:0];
      entry_cand[i].idx   = QIdxW'(i);
      entry_cand[i].widx  = fwd_idx_q[i];
      entry_cand[i].port  = port_q[i];
      entry_cand[i].slot  = slot_q[i];
      entry_cand[i].daddr = daddr_q[i];
      group_cand[i]       = entry_cand[i];
      {group_cand[i].daddr.rank, group_cand[i].daddr.bg} = '0;
    end

    ins_cand       = '0;
    ins_cand.valid = 1'b1;
    ins_cand.fresh = 1'b1;
    ins_cand.scrub = (ins_i.cls == ClsScrub);
    ins_cand.prio  = (ins_i.cls == ClsUrgent) ? PrioUrgent : PrioNormal;
    ins_cand.idx   = ins_idx;
    ins_cand.port  = ins_i.port;
    ins_cand.slot  = ins_i.slot;
    ins_cand.daddr = ins_i.daddr;
  end

  // Payload of the selected entry, valid only when one is selected
  function automatic opd_qcand_t select_cand(logic [Depth-1:0] sel, opd_qcand_t cand[Depth]);
    opd_qcand_t result;
    result = '0;
    for (int i = 0; i < Depth; i++) begin
      if (sel[i]) begin
        result |= cand[i];
      end
    end
    return result;
  endfunction

  // The entry picked in this cycle is dropped from its slot. An empty slot
  // takes the read being written so that an idle read is picked next cycle.
  opd_qcand_grp_t    cas_d;
  opd_qcand_grp_t    miss_d;
  opd_qcand_t        fwd_d;
  logic              ins_group_match;
  logic [GroupW-1:0] group_number;

  always_comb begin
    cas_d  = '0;
    miss_d = '0;
    for (int r = 0; r < Ranks; r++) begin
      for (int g = 0; g < NumBg; g++) begin
        group_number    = GroupW'(r * NumBg + g);
        ins_group_match = ins_valid_i && ({ins_i.daddr.rank, ins_i.daddr.bg} == group_number);

        cas_d[r][g] = with_group(select_cand(cas_sel[r*NumBg+g], group_cand), group_number);
        if (picked && (cas_d[r][g].idx == ctl_i.rq_idx)) begin
          cas_d[r][g].valid = 1'b0;
        end
        if (!cas_d[r][g].valid && ins_group_match && ins_hit_fill_i) begin
          cas_d[r][g] = ins_cand;
        end

        miss_d[r][g] = with_group(select_cand(miss_sel[r*NumBg+g], group_cand), group_number);
        if (picked && (miss_d[r][g].idx == ctl_i.rq_idx)) begin
          miss_d[r][g].valid = 1'b0;
        end
        if (!miss_d[r][g].valid && ins_group_match && !ins_hit_fill_i) begin
          miss_d[r][g]       = ins_cand;
          miss_d[r][g].fresh = 1'b0;
        end
      end
    end

    fwd_d = select_cand(fwd_sel[0], entry_cand);
    if (picked && (fwd_d.idx == ctl_i.rq_idx)) begin
      fwd_d.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_o  <= '0;
      miss_o <= '0;
      fwd_o  <= '0;
    end else begin
      cas_o  <= cas_d;
      miss_o <= miss_d;
      fwd_o  <= fwd_d;
    end
  end

  // ===========================================================================
  // Summary
  // ===========================================================================

  logic [Depth-1:0] elig_any;
  logic [Depth-1:0] pend_live;
  logic [Depth-1:0] urgent_dram;
  logic [Depth-1:0] hit_dram;
  logic             ins_urgent;

  // The read written in the previous cycle is counted while its CAM runs.
  // Without it an urgent read would drop out of the level for that cycle,
  // and write mode could come back for one bundle after its first pick.
  assign elig_any    = cas_elig | miss_elig | fwd_elig;
  assign pend_live   = pend_vec & valid_q & ~picked_vec;
  assign urgent_dram = valid_q & ~fwd_q & urgent;
  assign hit_dram    = valid_q & ~fwd_q & hit_q;
  assign ins_urgent  = ins_valid_i && (ins_i.cls == ClsUrgent);

  logic                     any_d;
  opd_prio_e                prio_d;
  logic      [NumBanks-1:0] urgent_bank_d;
  logic      [MaxRanks-1:0] urgent_act_d;
  logic      [MaxRanks-1:0] urgent_rd_d;
  logic      [NumBanks-1:0] hit_one_d;
  logic      [NumBanks-1:0] hit_two_d;
  logic      [NumBanks-1:0] hit_elig_d;
  opd_prio_e [NumBanks-1:0] hit_prio_d;
  logic      [   Depth-1:0] bank_hits     [NumBanks];

  always_comb begin
    any_d  = ins_valid_i || (|elig_any) || (|pend_live);
    prio_d = max_prio(elig_any | pend_live, aged_q, urgent);
    if (ins_urgent && (prio_d == PrioNormal)) begin
      prio_d = PrioUrgent;
    end

    urgent_bank_d = '0;
    urgent_act_d  = '0;
    urgent_rd_d   = '0;
    hit_elig_d    = '0;
    bank_hits     = '{default: '0};
    for (int i = 0; i < Depth; i++) begin
      if (urgent_dram[i]) begin
        urgent_bank_d[bank_index(daddr_q[i])] = 1'b1;
        if (!hit_q[i]) begin
          urgent_act_d[daddr_q[i].rank] = 1'b1;
        end
        if (prep_q[i]) begin
          urgent_rd_d[daddr_q[i].rank] = 1'b1;
        end
      end
      if (hit_dram[i]) begin
        bank_hits[bank_index(daddr_q[i])][i] = 1'b1;
      end
      // Hits that can issue now guard their row against a PRE
      if (cas_elig[i]) begin
        hit_elig_d[bank_index(daddr_q[i])] = 1'b1;
      end
    end
    // Eligible hits are row hits, so the row-hit masks of the banks select them
    for (int b = 0; b < NumBanks; b++) begin
      logic [Depth-1:0] in_bank;
      in_bank = bank_hits[b] & cas_elig;
      {hit_two_d[b], hit_one_d[b]} = any_and_two(RdqDepth'(bank_hits[b]));
      hit_prio_d[b] = flag_prio(|(in_bank & aged_q), |(in_bank & urgent),
                                |(in_bank & aged_q & urgent));
    end

    if (ins_urgent) begin
      urgent_bank_d[bank_index(ins_i.daddr)] = 1'b1;
      if (ins_hit_i) begin
        urgent_rd_d[ins_i.daddr.rank] = 1'b1;
      end else begin
        urgent_act_d[ins_i.daddr.rank] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_o         <= 1'b0;
      prio_o        <= PrioNormal;
      urgent_bank_o <= '0;
      urgent_act_o  <= '0;
      urgent_rd_o   <= '0;
      hit_one_o     <= '0;
      hit_two_o     <= '0;
      hit_elig_o    <= '0;
      hit_prio_o    <= {NumBanks{PrioNormal}};
    end else begin
      any_o         <= any_d;
      prio_o        <= prio_d;
      urgent_bank_o <= urgent_bank_d;
      urgent_act_o  <= urgent_act_d;
      urgent_rd_o   <= urgent_rd_d;
      hit_one_o     <= hit_one_d;
      hit_two_o     <= hit_two_d;
      hit_elig_o    <= hit_elig_d;
      hit_prio_o    <= hit_prio_d;
    end
  end

  // ===========================================================================
  // Rank activity for the maintenance unit
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_busy_o  <= '0;
      urgent_any_o <= 1'b0;
    end else begin
      rank_busy_o  <= '0;
      urgent_any_o <= |(valid_q & urgent);
      for (int i = 0; i < Depth; i++) begin
        if (valid_q[i]) begin
          rank_busy_o[daddr_q[i].rank] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (Ranks < 1 || Ranks > MaxRanks) begin : g_bad_ranks
    $fatal(1, "opd_rd_queue: Ranks %0d outside 1 to %0d", Ranks, MaxRanks);
  end

`ifndef SYNTHESIS
  a_ins_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ins_valid_i |-> (free_q != '0) && !valid_q[ins_idx]);

  a_pick_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) picked |-> valid_q[ctl_i.rq_idx]);

  a_fwd_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctl_i.op == QopFwd) |-> fwd_q[ctl_i.rq_idx] && fwd_ready_q[ctl_i.rq_idx]);

  a_read_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctl_i.op == QopRead) |-> !fwd_q[ctl_i.rq_idx] && !rar_q[ctl_i.rq_idx]);

  a_removed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) picked |=> !valid_q[$past(ctl_i.rq_idx)]);

  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_q == (QIdxW + 1)'(Depth - $countones(
      valid_q
  )));

  // A read-after-read dependency always names a live, older DRAM-bound read
  for (genvar i = 0; i < Depth; i++) begin : g_dep_chk
    a_rar_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[i] && rar_q[i] |-> valid_q[rar_idx_q[i]] && !fwd_q[rar_idx_q[i]]);
  end

  // A lend names an entry that was a live DRAM-bound read in the naming
  // cycle. It is dropped only when that read was picked there, and an entry
  // that it does reach has been live since, never freed and written again.
  logic [Depth-1:0] a_valid_q;
  logic [Depth-1:0] a_picked_q;
  logic [Depth-1:0] a_dram_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q  <= '0;
      a_picked_q <= '0;
      a_dram_q   <= '0;
    end else begin
      a_valid_q  <= valid_q;
      a_picked_q <= picked_vec;
      a_dram_q   <= valid_q & ~fwd_q;
    end
  end

  a_rar_lend_named :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rar_lend_q |-> a_valid_q[rar_lend_idx_q] && a_dram_q[rar_lend_idx_q]);

  a_rar_lend_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rar_lend_q && !valid_q[rar_lend_idx_q] |-> a_picked_q[rar_lend_idx_q]);

  a_rar_lend_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rar_lend_q && valid_q[rar_lend_idx_q] |->
      !a_picked_q[rar_lend_idx_q] && !fwd_q[rar_lend_idx_q]);

  // The registered line compare agrees with the entries of the CAM cycle
  logic [Depth-1:0] a_pend_line;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      a_pend_line[i] = same_line(daddr_q[i], daddr_q[pend_idx_q]);
    end
  end

  a_pend_line_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pend_valid_q |-> ((pend_line_q ^ a_pend_line) & valid_q & ~pend_vec) == '0);

  // An entry never sits ahead of one whose burst is older
  logic [Depth-1:0] a_live;
  logic [Depth-1:0] a_age_inverted;

  assign a_live = valid_q & ~pend_vec;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      a_age_inverted[i] = 1'b0;
      for (int j = 0; j < Depth; j++) begin
        if (a_live[i] && a_live[j] && older[i][j] && (age_q[j] < age_q[i])) begin
          a_age_inverted[i] = 1'b1;
        end
      end
    end
  end

  a_age_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_age_inverted == '0);

  a_pend_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pend_valid_q |-> (age_q[pend_idx_q] == pend_age_q));

  // A forward source slot stays allocated until its forward is done
  for (genvar i = 0; i < Depth; i++) begin : g_fwd_chk
    a_fwd_src_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wq_alloc_valid_i && valid_q[i] && fwd_q[i] |-> (fwd_idx_q[i] != wq_alloc_idx_i));
  end
`endif

endmodule
