// =============================================================================
// opd_wr_queue.sv : write queue entries, chains and retire
// =============================================================================

module opd_wr_queue
  import opd_pkg::*;
#(
    parameter int unsigned Depth = WrqDepth,
    // Ranks whose candidate groups are built, below MaxRanks only in layout
    parameter int unsigned Ranks = MaxRanks
) (
    input logic clk_i,
    // The assertions use the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Aging thresholds indexed by opd_age_cls_e, and their order
    input logic [3:0][AgeW-1:0] age_thr_i,
    input logic [3:0]           urgent_first_i,
    input logic [3:0]           read_first_i,
    input logic [7:0]           alert_window_i,

    // Insertion
    input  logic                    ins_valid_i,
    input  opd_wq_ins_t             ins_i,
    input  logic                    ins_hit_i,
    output logic        [QIdxW-1:0] ins_idx_o,
    output logic        [  QIdxW:0] free_o,
    output logic        [  QIdxW:0] pending_o,

    // Write written in the previous cycle, probed against the read queue
    output logic                   pend_valid_o,
    output opd_daddr_t             pend_daddr_o,
    input  logic                   war_valid_i,
    input  logic       [QIdxW-1:0] war_idx_i,

    // Forward probe of the pending read, whose line is compared in the
    // cycle it is written to the read queue
    input  opd_daddr_t             rd_ins_daddr_i,
    input  logic                   rprobe_valid_i,
    input  opd_cls_e               rprobe_cls_i,
    output logic                   fwd_found_o,
    output logic       [QIdxW-1:0] fwd_idx_o,
    output logic                   fwd_ready_o,

    // Chain of a forward source, lent the urgent class by a promoted read
    input  opd_widx_t              chain_lend_i,

    // Bank readiness and pick of this cycle, rank readiness unused
    /* verilator lint_off UNUSEDSIGNAL */
    input opd_ready_t     ready_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input opd_bundle_t    pick_i,
    input opd_sched_ctl_t ctl_i,
    input opd_widx_t      merge_done_i,
    input opd_widx_t      wdb_read_done_i,
    input logic           retire_hold_i,
    input logic           replay_busy_i,

    // Candidates
    output opd_qcand_grp_t wr_cas_o,
    output opd_qcand_grp_t rmw_cas_o,
    output opd_qcand_grp_t miss_o,

    // Summary
    output logic                     wr_any_o,
    output opd_prio_e                wr_prio_o,
    output logic                     rmw_any_o,
    output opd_prio_e                rmw_prio_o,
    output logic      [NumBanks-1:0] urgent_bank_o,
    output logic      [MaxRanks-1:0] urgent_act_o,
    output logic      [MaxRanks-1:0] urgent_rd_o,
    output logic      [NumBanks-1:0] hit_wr_o,
    output logic      [NumBanks-1:0] hit_rmw_o,
    output logic      [NumBanks-1:0] hit_one_o,
    output logic      [NumBanks-1:0] hit_two_o,
    output opd_prio_e [NumBanks-1:0] hit_wr_prio_o,
    output opd_prio_e [NumBanks-1:0] hit_rmw_prio_o,

    // Rank activity
    output logic [MaxRanks-1:0] rank_busy_o,
    output logic                urgent_any_o
);

  // ===========================================================================
  // Entry state
  // ===========================================================================

  // Flags are vectors over the entries, fields are arrays
  logic         [Depth-1:0] valid_q;
  logic         [Depth-1:0] cam_q;
  logic         [Depth-1:0] own_urgent_q;
  logic         [Depth-1:0] scrub_q;
  logic         [Depth-1:0] partial_q;
  logic         [Depth-1:0] rmw_done_q;
  logic         [Depth-1:0] cas_done_q;
  logic         [Depth-1:0] hit_q;
  logic         [Depth-1:0] waw_q;
  logic         [Depth-1:0] war_q;
  logic         [Depth-1:0] newest_q;
  logic         [Depth-1:0] lent_q;
  logic         [Depth-1:0] aged_q;
  logic         [Depth-1:0] link_full_q;
  opd_daddr_t               daddr_q        [Depth];
  logic         [PortW-1:0] port_q         [Depth];
  logic         [QIdxW-1:0] waw_idx_q      [Depth];
  logic         [QIdxW-1:0] war_idx_q      [Depth];
  logic         [ AgeW-1:0] age_q          [Depth];
  opd_age_cls_e             age_cls_q      [Depth];
  logic         [ PinW-1:0] pins_q         [Depth];
  logic         [      7:0] window_q       [Depth];

  logic                     pend_valid_q;
  logic         [QIdxW-1:0] pend_idx_q;
  opd_daddr_t               pend_daddr_q;
  logic         [Depth-1:0] probe_line_q;
  logic         [  QIdxW:0] free_q;
  logic         [  QIdxW:0] pending_q;

  localparam int unsigned BuiltGroups = Ranks * NumBg;

  logic         [QIdxW-1:0] ins_idx;
  logic         [Depth-1:0] ins_vec;
  logic         [Depth-1:0] pend_vec;
  logic                     cas_picked;
  logic                     rmw_picked;
  logic                     rd_picked;
  logic         [Depth-1:0] cas_picked_vec;
  logic         [Depth-1:0] rmw_picked_vec;
  logic         [Depth-1:0] pin_picked_vec;
  logic         [Depth-1:0] wq_picked_vec;
  logic         [Depth-1:0] merge_done_vec;
  logic                     wdb_merge_pick;

  assign ins_idx        = first_free(valid_q);
  assign ins_idx_o      = ins_idx;
  assign ins_vec        = ins_valid_i ? (Depth'(1) << ins_idx) : '0;
  assign pend_vec       = pend_valid_q ? (Depth'(1) << pend_idx_q) : '0;
  assign cas_picked     = (ctl_i.op == QopWrite);
  assign rmw_picked     = (ctl_i.op == QopRmw);
  assign rd_picked      = (ctl_i.op == QopRead) || (ctl_i.op == QopFwd);
  assign cas_picked_vec = ctl_i.wr_hot[Depth-1:0];
  assign rmw_picked_vec = ctl_i.rmw_hot[Depth-1:0];
  assign pin_picked_vec = ctl_i.wr_hot[Depth-1:0] | ctl_i.src_hot[Depth-1:0];
  assign wq_picked_vec  = ctl_i.wr_hot[Depth-1:0] | ctl_i.rmw_hot[Depth-1:0];
  assign merge_done_vec = merge_done_i.valid ? (Depth'(1) << merge_done_i.idx) : '0;
  assign wdb_merge_pick = rmw_picked && (pick_i.cas.kind == CasFwd);

  // ===========================================================================
  // CAM of the pending write
  // ===========================================================================

  // Older writes of the same line still in the CAM. Same-line writes issue in
  // insertion order, so only the newest match can still be unissued, and it
  // alone becomes the dependency.
  logic [Depth-1:0] waw_match;
  logic [Depth-1:0] waw_newest;
  logic             waw_set;

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      waw_match[j] = pend_valid_q && valid_q[j] && cam_q[j] && !pend_vec[j] &&
          same_line(daddr_q[j], pend_daddr_q);
    end
  end

  logic [QIdxW-1:0] waw_newest_idx;

  assign waw_newest     = waw_match & newest_q;
  assign waw_newest_idx = onehot_index(waw_newest);
  assign waw_set        = pend_valid_q && (|(waw_newest & ~cas_done_q & ~cas_picked_vec));
  assign pend_valid_o = pend_valid_q;
  assign pend_daddr_o = pend_daddr_q;

  // ===========================================================================
  // Reads inside the replay window
  // ===========================================================================

  // A read that has already left the read queue can still be lost to an
  // alert. Each bank keeps the cycles left until its latest read CAS is out of
  // the window, and a new write starts from that count.
  logic [      7:0] read_window_q  [NumBanks];
  logic             read_picked;
  logic             read_same_bank;
  logic [BankW-1:0] pend_bank;
  logic [      7:0] pend_read_wait;

  assign read_picked    = pick_i.cas.valid && (pick_i.cas.kind == CasRd);
  assign pend_bank      = bank_index(pend_daddr_q);
  assign read_same_bank = ctl_i.rd_hot[pend_bank];
  assign pend_read_wait = read_same_bank ? alert_window_i : read_window_q[pend_bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_window_q <= '{default: '0};
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (ctl_i.rd_hot[b]) begin
          read_window_q[b] <= alert_window_i;
        end else begin
          read_window_q[b] <= read_window_q[b] - 8'(read_window_q[b] != '0);
        end
      end
    end
  end

  // ===========================================================================
  // Forward probe of the pending read
  // ===========================================================================

  // A write written in the same cycle as the read is the older of the two,
  // and it is the newest entry of its line until its own CAM runs.
  // The line compare runs a cycle early against the next entry addresses, so
  // the slot being written is compared with the incoming write.
  logic [Depth-1:0] probe_line;
  logic [Depth-1:0] line_match;
  logic [Depth-1:0] fwd_vec;
  logic [Depth-1:0] chain;
  logic             pend_match;
  logic             read_waits;

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      probe_line[j] = ins_vec[j] ? same_line(ins_i.daddr, rd_ins_daddr_i) :
          same_line(daddr_q[j], rd_ins_daddr_i);
      line_match[j] = rprobe_valid_i && valid_q[j] && cam_q[j] && probe_line_q[j];
    end
  end

  // The forward source is one-hot, so its partial flag is read with an
  // AND-OR rather than through its encoded index
  assign pend_match = |(line_match & pend_vec);
  assign fwd_vec = pend_match ? pend_vec : (line_match & newest_q);
  assign fwd_found_o = |fwd_vec;
  assign fwd_idx_o = onehot_index(fwd_vec);
  assign fwd_ready_o = !(|(fwd_vec & partial_q & ~merge_done_vec));
  assign read_waits = fwd_found_o && !fwd_ready_o;
  assign chain = line_match & ~cas_done_q;

  // ===========================================================================
  // Late chain lend
  // ===========================================================================

  // The line of the named source is registered first, and the chain is
  // matched a cycle later, so neither step adds to the probe path
  logic             lend_valid_q;
  opd_daddr_t       lend_daddr_q;
  logic [Depth-1:0] lend_chain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lend_valid_q <= 1'b0;
      lend_daddr_q <= '0;
    end else begin
      lend_valid_q <= chain_lend_i.valid;
      lend_daddr_q <= daddr_q[chain_lend_i.idx];
    end
  end

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      lend_chain[j] = lend_valid_q && valid_q[j] && cam_q[j] && !cas_done_q[j] &&
                      same_line(daddr_q[j], lend_daddr_q);
    end
  end

  // ===========================================================================
  // Entry update
  // ===========================================================================

  logic [Depth-1:0] drop_cam;
  logic [Depth-1:0] release_slot;

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      drop_cam[j]     = !retire_hold_i && valid_q[j] && cam_q[j] && cas_done_q[j] && (window_q[j] == '0) &&
                        (pins_q[j] == '0);
      release_slot[j] = valid_q[j] && !cam_q[j] && (pins_q[j] == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      cam_q        <= '0;
      daddr_q      <= '{default: '0};
      own_urgent_q <= '0;
      scrub_q      <= '0;
      port_q       <= '{default: '0};
      partial_q    <= '0;
      rmw_done_q   <= '0;
      cas_done_q   <= '0;
      hit_q        <= '0;
      waw_q        <= '0;
      waw_idx_q    <= '{default: '0};
      war_q        <= '0;
      war_idx_q    <= '{default: '0};
      newest_q     <= '0;
      lent_q       <= '0;
      age_q        <= '{default: '0};
      age_cls_q    <= '{default: AgeClsWrite};
      aged_q       <= '0;
      link_full_q  <= '0;
      pins_q       <= '{default: '0};
      window_q     <= '{default: '0};
      pend_valid_q <= 1'b0;
      pend_idx_q   <= '0;
      pend_daddr_q <= '0;
      probe_line_q <= '0;
      free_q       <= (QIdxW + 1)'(Depth);
      pending_q    <= '0;
    end else begin
      // Every entry
      for (int j = 0; j < Depth; j++) begin
        hit_q[j]    <= row_hit_next(daddr_q[j], hit_q[j], pick_i);
        age_q[j]    <= valid_q[j] ? (age_q[j] + AgeW'(age_q[j] != '1)) : '0;
        aged_q[j]   <= valid_q[j] && !cas_done_q[j] && (age_q[j] >= age_thr_i[age_cls_q[j]]);
        window_q[j] <= window_q[j] - 8'(window_q[j] != '0);

        if (waw_q[j] && cas_picked_vec[waw_idx_q[j]]) begin
          waw_q[j] <= 1'b0;
        end
        if (waw_q[j] && merge_done_i.valid && (waw_idx_q[j] == merge_done_i.idx)) begin
          link_full_q[j] <= 1'b1;
        end
        // Before its CAS, window_q counts the window of the last older read
        if (war_q[j] && rd_picked && (war_idx_q[j] == ctl_i.rq_idx)) begin
          war_q[j]    <= 1'b0;
          window_q[j] <= alert_window_i;
        end

        // A read waiting on this line lends its class to the whole chain
        if (read_waits && chain[j]) begin
          if (rprobe_cls_i == ClsUrgent) begin
            lent_q[j] <= 1'b1;
            if (urgent_first_i[age_cls_q[j]]) begin
              age_cls_q[j] <= AgeClsUrgent;
            end
          end else if (read_first_i[age_cls_q[j]]) begin
            age_cls_q[j] <= AgeClsRead;
          end
        end

        if (lend_chain[j]) begin
          lent_q[j] <= 1'b1;
          if (urgent_first_i[age_cls_q[j]]) begin
            age_cls_q[j] <= AgeClsUrgent;
          end
        end

        // The pending write becomes the newest entry of its line
        if (waw_match[j]) begin
          newest_q[j] <= 1'b0;
        end

        // Retire by leaving the CAM first and releasing the slot a cycle later
        if (drop_cam[j]) begin
          cam_q[j]    <= 1'b0;
          newest_q[j] <= 1'b0;
        end
        if (release_slot[j]) begin
          valid_q[j] <= 1'b0;
        end

        // Write CAS picks and forwards hold the WDB word until it is read
        pins_q[j] <= pins_q[j]
                   + PinW'(pin_picked_vec[j])
                   + PinW'(replay_busy_i && pick_i.cas.valid && pick_i.cas.kind == CasWr && pick_i.cas.tag.widx == QIdxW'(j))
                   + PinW'(fwd_found_o && fwd_vec[j])
                   - PinW'(wdb_read_done_i.valid && (wdb_read_done_i.idx == QIdxW'(j)));
      end

      // CAM result
      if (pend_valid_q) begin
        waw_q[pend_idx_q]     <= waw_set;
        waw_idx_q[pend_idx_q] <= waw_newest_idx;
        war_q[pend_idx_q]     <= war_valid_i;
        war_idx_q[pend_idx_q] <= war_idx_i;
        window_q[pend_idx_q]  <= pend_read_wait;
      end

      // Older write of the line already holds a full line
      if (pend_valid_q) begin
        link_full_q[pend_idx_q] <= |(waw_newest & (~partial_q | merge_done_vec));
      end

      // Picks
      for (int j = 0; j < Depth; j++) begin
        if (cas_picked_vec[j]) begin
          cas_done_q[j] <= 1'b1;
          window_q[j]   <= alert_window_i;
        end
        if (rmw_picked_vec[j]) begin
          rmw_done_q[j] <= 1'b1;
        end
      end
      if (merge_done_i.valid) begin
        partial_q[merge_done_i.idx] <= 1'b0;
      end

      // Insertion
      pend_valid_q <= ins_valid_i;
      pend_idx_q   <= ins_idx;
      pend_daddr_q <= ins_i.daddr;
      probe_line_q <= probe_line;
      if (ins_valid_i) begin
        valid_q[ins_idx]      <= 1'b1;
        cam_q[ins_idx]        <= 1'b1;
        daddr_q[ins_idx]      <= ins_i.daddr;
        own_urgent_q[ins_idx] <= (ins_i.cls == ClsUrgent);
        scrub_q[ins_idx]      <= (ins_i.cls == ClsScrub);
        port_q[ins_idx]       <= ins_i.port;
        partial_q[ins_idx]    <= ins_i.partial;
        rmw_done_q[ins_idx]   <= 1'b0;
        cas_done_q[ins_idx]   <= 1'b0;
        hit_q[ins_idx]        <= ins_hit_i;
        waw_q[ins_idx]        <= 1'b0;
        war_q[ins_idx]        <= 1'b0;
        newest_q[ins_idx]     <= 1'b1;
        lent_q[ins_idx]       <= 1'b0;
        age_q[ins_idx]        <= '0;
        aged_q[ins_idx]       <= 1'b0;
        age_cls_q[ins_idx]    <= (ins_i.cls == ClsUrgent) ? AgeClsUrgent : AgeClsWrite;
        window_q[ins_idx]     <= '0;
        link_full_q[ins_idx]  <= 1'b0;
      end

      free_q    <= free_q - (QIdxW + 1)'(ins_valid_i) + (QIdxW + 1)'($countones(release_slot));
      pending_q <= pending_q + (QIdxW + 1)'(ins_valid_i) - (QIdxW + 1)'(cas_picked);
    end
  end

  assign free_o    = free_q;
  assign pending_o = pending_q;

  // ===========================================================================
  // Eligibility and priority
  // ===========================================================================

  logic      [ Depth-1:0] urgent;
  logic      [ Depth-1:0] live;
  logic      [ Depth-1:0] wr_cas_elig;
  logic      [ Depth-1:0] rmw_cas_elig;
  logic      [ Depth-1:0] miss_elig;
  logic      [ Depth-1:0] rmw_wait;
  logic      [ Depth-1:0] wdb_elig;
  opd_prio_e              prio         [Depth];
  logic      [GroupW-1:0] group        [Depth];
  logic      [ Depth-1:0] group_age    [Depth];
  logic      [       2:0] wr_cas_key   [Depth];
  logic      [       2:0] rmw_cas_key  [Depth];
  logic      [       3:0] miss_key     [Depth];
  logic      [ Depth-1:0] built;

  logic [NumBanks-1:0] miss_ready;

  assign miss_ready = ready_i.act | ready_i.pre;

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      urgent[j] = own_urgent_q[j] || lent_q[j];
      prio[j] = opd_prio_e'({aged_q[j], urgent[j]});
      live[j] = valid_q[j] && !cas_done_q[j] && !pend_vec[j] && !waw_q[j];
      rmw_wait[j] = partial_q[j] && !rmw_done_q[j];
      wr_cas_elig[j] = live[j] && !partial_q[j] && !war_q[j] && (window_q[j] == '0) &&
                       !retire_hold_i && hit_q[j];
      rmw_cas_elig[j] = live[j] && rmw_wait[j] && hit_q[j];
      // A partial write behind a full one merges from that write's WDB word
      wdb_elig[j] = valid_q[j] && !cas_done_q[j] && !pend_vec[j] && waw_q[j] &&
                    rmw_wait[j] && link_full_q[j];
      miss_elig[j] = live[j] && !hit_q[j] && (partial_q[j] ? !rmw_done_q[j] : !war_q[j]);
      group[j] = {daddr_q[j].rank, daddr_q[j].bg};
      built[j] = int'(daddr_q[j].rank) < Ranks;
      // Within a priority, entries whose bank is ready now come first
      wr_cas_key[j] = {prio[j], ready_i.wr[bank_index(daddr_q[j])]};
      rmw_cas_key[j] = {prio[j], ready_i.rd[bank_index(daddr_q[j])] || waw_q[j]};
      // Misses of the current direction come next
      miss_key[j] = {
        prio[j],
        rmw_wait[j] ^ ctl_i.write_mode,
        miss_ready[bank_index(daddr_q[j])]
      };
    end
  end

  // Every pick here is per group, so the full order is left out
  // verilator lint_off PINCONNECTEMPTY
  opd_age_matrix #(
      .Depth    (Depth),
      .SlotW    (GroupW),
      .FullOrder(1'b0)
  ) u_age (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ins_valid_i    (ins_valid_i),
      .ins_idx_i      (ins_idx),
      .ins_slot_i     ({ins_i.daddr.rank, ins_i.daddr.bg}),
      .fix_i          ('0),
      .fix_older_i    ('0),
      .slot_i         (group),
      .older_o        (),
      .older_in_slot_o(group_age)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // First pick stage
  // ===========================================================================

  logic [Depth-1:0] wr_cas_sel [BuiltGroups];
  logic [Depth-1:0] rmw_cas_sel[BuiltGroups];
  logic [Depth-1:0] miss_sel   [BuiltGroups];

  opd_age_pick #(
      .Depth   (Depth),
      .NumSlots(BuiltGroups),
      .SlotW   (GroupW)
  ) u_pick_wr_cas (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .elig_i (wr_cas_elig & built),
      .key_i  (wr_cas_key),
      .slot_i (group),
      .older_i(group_age),
      .sel_o  (wr_cas_sel)
  );

  opd_age_pick #(
      .Depth   (Depth),
      .NumSlots(BuiltGroups),
      .SlotW   (GroupW)
  ) u_pick_rmw_cas (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .elig_i ((rmw_cas_elig | wdb_elig) & built),
      .key_i  (rmw_cas_key),
      .slot_i (group),
      .older_i(group_age),
      .sel_o  (rmw_cas_sel)
  );

  opd_age_pick #(
      .Depth   (Depth),
      .NumSlots(BuiltGroups),
      .SlotW   (GroupW),
      .KeyW    (4)
  ) u_pick_miss (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .elig_i (miss_elig & built),
      .key_i  (miss_key),
      .slot_i (group),
      .older_i(group_age),
      .sel_o  (miss_sel)
  );

  // ===========================================================================
  // Candidate registers
  // ===========================================================================

  opd_qcand_t entry_cand[Depth];

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      entry_cand[j]       = '0;
      entry_cand[j].valid = 1'b1;
      entry_cand[j].rmw   = rmw_wait[j];
      entry_cand[j].scrub = scrub_q[j];
      entry_cand[j].prio  = prio[j];
      entry_cand[j].age   = (|age_q[j][AgeW-1:AgeKeyW]) ? '1 : age_q[j][AgeKeyW-1:0];
      entry_cand[j].idx   = QIdxW'(j);
      entry_cand[j].widx  = waw_q[j] ? waw_idx_q[j] : QIdxW'(j);
      entry_cand[j].port  = port_q[j];
      entry_cand[j].daddr = daddr_q[j];
      {entry_cand[j].daddr.rank, entry_cand[j].daddr.bg} = '0;
    end
  end

  function automatic opd_qcand_t select_cand(logic [Depth-1:0] sel, opd_qcand_t cand[Depth]);
    opd_qcand_t result;
    result = '0;
    for (int j = 0; j < Depth; j++) begin
      if (sel[j]) begin
        result |= cand[j];
      end
    end
    return result;
  endfunction

  // The entry picked in this cycle is dropped from its slot
  opd_qcand_grp_t    wr_cas_d;
  opd_qcand_grp_t    rmw_cas_d;
  opd_qcand_grp_t    miss_d;
  logic [GroupW-1:0] group_number;

  always_comb begin
    wr_cas_d  = '0;
    rmw_cas_d = '0;
    miss_d    = '0;
    for (int r = 0; r < Ranks; r++) begin
      for (int g = 0; g < NumBg; g++) begin
        group_number    = GroupW'(r * NumBg + g);
        wr_cas_d[r][g]  = with_group(select_cand(wr_cas_sel[r*NumBg+g], entry_cand), group_number);
        rmw_cas_d[r][g] = with_group(select_cand(rmw_cas_sel[r*NumBg+g], entry_cand), group_number);
        miss_d[r][g]    = with_group(select_cand(miss_sel[r*NumBg+g], entry_cand), group_number);
        if (|(wr_cas_sel[r*NumBg+g] & wq_picked_vec)) begin
          wr_cas_d[r][g].valid = 1'b0;
        end
        if (|(rmw_cas_sel[r*NumBg+g] & wq_picked_vec)) begin
          rmw_cas_d[r][g].valid = 1'b0;
        end
        if (|(miss_sel[r*NumBg+g] & wq_picked_vec)) begin
          miss_d[r][g].valid = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_cas_o  <= '0;
      rmw_cas_o <= '0;
      miss_o    <= '0;
    end else begin
      wr_cas_o  <= wr_cas_d;
      rmw_cas_o <= rmw_cas_d;
      miss_o    <= miss_d;
    end
  end

  // ===========================================================================
  // Summary
  // ===========================================================================

  logic      [   Depth-1:0] wr_elig;
  logic      [   Depth-1:0] rmw_elig;
  logic      [   Depth-1:0] queued;
  logic                     wr_any_d;
  logic                     rmw_any_d;
  opd_prio_e                wr_level;
  opd_prio_e                rmw_level;
  logic      [NumBanks-1:0] urgent_bank_d;
  logic      [MaxRanks-1:0] urgent_act_d;
  logic      [MaxRanks-1:0] urgent_rd_d;
  logic      [NumBanks-1:0] hit_wr_d;
  logic      [NumBanks-1:0] hit_rmw_d;
  logic      [NumBanks-1:0] hit_one_d;
  logic      [NumBanks-1:0] hit_two_d;
  opd_prio_e [NumBanks-1:0] hit_wr_prio_d;
  opd_prio_e [NumBanks-1:0] hit_rmw_prio_d;
  logic      [   Depth-1:0] bank_hits     [NumBanks];

  assign wr_elig  = wr_cas_elig | (miss_elig & ~rmw_wait);
  assign rmw_elig = rmw_cas_elig | (miss_elig & rmw_wait);
  assign queued   = valid_q & ~cas_done_q;

  always_comb begin
    wr_any_d      = |wr_elig;
    rmw_any_d     = |rmw_elig;
    wr_level      = max_prio(wr_elig, aged_q, urgent);
    rmw_level     = max_prio(rmw_elig, aged_q, urgent);

    urgent_bank_d = '0;
    urgent_act_d  = '0;
    urgent_rd_d   = '0;
    hit_wr_d      = '0;
    hit_rmw_d     = '0;
    bank_hits     = '{default: '0};
    for (int j = 0; j < Depth; j++) begin
      // An urgent write chained behind an older write of its line does not
      // claim the bank. The claim would stop the normal hits that guard the
      // row, so the older write could not get its own row until it aged.
      if (queued[j] && urgent[j] && !waw_q[j]) begin
        urgent_bank_d[bank_index(daddr_q[j])] = 1'b1;
        if (rmw_wait[j] && !hit_q[j]) begin
          urgent_act_d[daddr_q[j].rank] = 1'b1;
        end
        if (rmw_wait[j] && hit_q[j]) begin
          urgent_rd_d[daddr_q[j].rank] = 1'b1;
        end
      end
      if (queued[j] && hit_q[j]) begin
        bank_hits[bank_index(daddr_q[j])][j] = 1'b1;
      end
      // Hits that can issue now guard their row against a PRE
      if (wr_cas_elig[j]) begin
        hit_wr_d[bank_index(daddr_q[j])] = 1'b1;
      end
      if (rmw_cas_elig[j]) begin
        hit_rmw_d[bank_index(daddr_q[j])] = 1'b1;
      end
    end
    // Eligible hits are queued row hits, so the row-hit masks of the banks
    // select them
    for (int b = 0; b < NumBanks; b++) begin
      logic [Depth-1:0] wr_in;
      logic [Depth-1:0] rmw_in;
      wr_in  = bank_hits[b] & wr_cas_elig;
      rmw_in = bank_hits[b] & rmw_cas_elig;
      {hit_two_d[b], hit_one_d[b]} = any_and_two(WrqDepth'(bank_hits[b]));
      hit_wr_prio_d[b] = flag_prio(|(wr_in & aged_q), |(wr_in & urgent),
                                   |(wr_in & aged_q & urgent));
      hit_rmw_prio_d[b] = flag_prio(|(rmw_in & aged_q), |(rmw_in & urgent),
                                    |(rmw_in & aged_q & urgent));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_any_o       <= 1'b0;
      wr_prio_o      <= PrioNormal;
      rmw_any_o      <= 1'b0;
      rmw_prio_o     <= PrioNormal;
      urgent_bank_o  <= '0;
      urgent_act_o   <= '0;
      urgent_rd_o    <= '0;
      hit_wr_o       <= '0;
      hit_rmw_o      <= '0;
      hit_one_o      <= '0;
      hit_two_o      <= '0;
      hit_wr_prio_o  <= {NumBanks{PrioNormal}};
      hit_rmw_prio_o <= {NumBanks{PrioNormal}};
    end else begin
      wr_any_o       <= wr_any_d;
      wr_prio_o      <= wr_level;
      rmw_any_o      <= rmw_any_d;
      rmw_prio_o     <= rmw_level;
      urgent_bank_o  <= urgent_bank_d;
      urgent_act_o   <= urgent_act_d;
      urgent_rd_o    <= urgent_rd_d;
      hit_wr_o       <= hit_wr_d;
      hit_rmw_o      <= hit_rmw_d;
      hit_one_o      <= hit_one_d;
      hit_two_o      <= hit_two_d;
      hit_wr_prio_o  <= hit_wr_prio_d;
      hit_rmw_prio_o <= hit_rmw_prio_d;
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
        if (valid_q[i] && !cas_done_q[i]) begin
          rank_busy_o[daddr_q[i].rank] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (Ranks < 1 || Ranks > MaxRanks) begin : g_bad_ranks
    $fatal(1, "opd_wr_queue: Ranks %0d outside 1 to %0d", Ranks, MaxRanks);
  end

`ifndef SYNTHESIS
  a_ins_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ins_valid_i |-> (free_q != '0) && !valid_q[ins_idx]);

  a_cas_pick_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cas_picked |-> valid_q[ctl_i.wq_idx] && !cas_done_q[ctl_i.wq_idx] &&
                   !partial_q[ctl_i.wq_idx] && !pend_vec[ctl_i.wq_idx]);

  a_rmw_pick_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rmw_picked |-> valid_q[ctl_i.wq_idx] && partial_q[ctl_i.wq_idx] &&
                   !rmw_done_q[ctl_i.wq_idx] && (!waw_q[ctl_i.wq_idx] || wdb_merge_pick));

  // The old-data read of a scrub writeback carries its mark
  a_rmw_writeback_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rmw_picked |-> pick_i.cas.tag.writeback == scrub_q[ctl_i.wq_idx]);

  // The write that a WDB merge reads holds a full line of the same address
  logic a_source_line;

  assign a_source_line = same_line(daddr_q[pick_i.cas.source], daddr_q[ctl_i.wq_idx]);

  a_wdb_merge_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wdb_merge_pick |-> valid_q[pick_i.cas.source] && !partial_q[pick_i.cas.source] &&
                       a_source_line);

  // Same-line writes reach DRAM in insertion order, after older reads
  a_chain_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cas_picked |-> !waw_q[ctl_i.wq_idx] && !war_q[ctl_i.wq_idx]);

  a_write_after_read_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cas_picked |-> (window_q[ctl_i.wq_idx] == '0) && !retire_hold_i);

  // The one-hot copies name exactly the entry and bank of the pick
  a_wr_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_i.wr_hot == (cas_picked ? (WrqDepth'(1) << ctl_i.wq_idx) : '0));

  a_rmw_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_i.rmw_hot == (rmw_picked ? (WrqDepth'(1) << ctl_i.wq_idx) : '0));

  a_src_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_i.src_hot == (wdb_merge_pick ? (WrqDepth'(1) << pick_i.cas.source) : '0));

  a_rd_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_i.rd_hot == (read_picked ? (NumBanks'(1) << bank_index(pick_i.cas.daddr)) : '0));

  a_cas_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cas_picked |=> cas_done_q[$past(
      ctl_i.wq_idx
  )]);

  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_q == (QIdxW + 1)'(Depth - $countones(
      valid_q
  )));

  a_pins_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wdb_read_done_i.valid |-> (pins_q[wdb_read_done_i.idx] != '0));

  a_merge_partial :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_done_i.valid |-> valid_q[merge_done_i.idx] && partial_q[merge_done_i.idx] &&
                           rmw_done_q[merge_done_i.idx]);

  // A chain dependency always names a live, unissued write
  for (genvar j = 0; j < Depth; j++) begin : g_dep_chk
    a_waw_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[j] && waw_q[j] |-> valid_q[waw_idx_q[j]] && !cas_done_q[waw_idx_q[j]]);
  end

  // The registered line compare agrees with the entries of the CAM cycle
  opd_daddr_t             a_probe_daddr_q;
  logic       [Depth-1:0] a_probe_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_probe_daddr_q <= '0;
    end else begin
      a_probe_daddr_q <= rd_ins_daddr_i;
    end
  end

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      a_probe_line[j] = same_line(daddr_q[j], a_probe_daddr_q);
    end
  end

  a_probe_line_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((probe_line_q ^ a_probe_line) & valid_q) == '0);

  a_pend_daddr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pend_valid_q |-> (pend_daddr_q == daddr_q[pend_idx_q]));

  // A forward never targets a slot that has left the CAM
  a_fwd_target_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_found_o |-> valid_q[fwd_idx_o] && cam_q[fwd_idx_o]);
`endif

endmodule
