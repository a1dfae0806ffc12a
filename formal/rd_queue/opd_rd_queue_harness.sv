// =============================================================================
// opd_rd_queue_harness.sv : reference read queue around opd_rd_queue
// =============================================================================

// The reference keeps every inserted read by slot with its burst age, its
// rank in burst-age order and in write order, its forward state and its
// same-line dependency, and predicts each candidate one cycle ahead. With
// Fair set, the environment also meets the fairness rules of the starvation
// bound and the bound is checked.
module opd_rd_queue_harness
  import opd_pkg::*;
#(
  parameter int unsigned Depth     = RdqDepth,
  parameter bit          Fair      = 1'b0,
  // Largest aging threshold of the read and scrub classes
  parameter int unsigned ThrMax    = 3,
  // Cycles a bank may go without its read and its ACT or PRE readiness
  parameter int unsigned ReadyGap  = 3,
  // Cycles a forward may wait for its merge
  parameter int unsigned MergeWait = 3,
  // Presentation of the oldest read by which it is picked, zero for none
  parameter int unsigned Passes    = 0,
  // With Fair set, every read is urgent instead of none
  parameter bit          Urgent    = 1'b0,
  // With Fair set, cycles from the AR of a line to its write, at most
  parameter int unsigned LateAge   = 8
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic           [3:0][AgeW-1:0] age_thr_i,
  input  logic           [     3:0]      urgent_first_i,
  input  logic                           ins_valid_i,
  input  opd_rq_ins_t                    ins_i,
  input  logic                           ins_hit_i,
  input  logic                           ins_hit_fill_i,
  input  logic                           cam_fwd_i,
  input  logic           [QIdxW-1:0]     cam_fwd_idx_i,
  input  logic                           cam_fwd_ready_i,
  input  logic                           wprobe_valid_i,
  input  opd_daddr_t                     wprobe_daddr_i,
  input  opd_ready_t                     ready_i,
  input  opd_bundle_t                    pick_i,
  input  opd_sched_ctl_t                 ctl_i,
  input  opd_widx_t                      merge_done_i,
  output logic           [  QIdxW:0]     free_o,
  output logic                           pend_valid_o,
  output opd_cls_e                       pend_cls_o,
  output logic                           pend_rar_o,
  output opd_qcand_grp_t                 cas_o,
  output opd_qcand_grp_t                 miss_o,
  output opd_qcand_t                     fwd_o
);

  // Age by which the oldest read is aged and eligible, the cycles it may go
  // unpresented, and the starvation bound
  localparam int unsigned Settle = (ThrMax > MergeWait) ? ThrMax : MergeWait;
  localparam int unsigned IdleBound = ReadyGap + Settle + 2;
  localparam int unsigned Credit = IdleBound * Passes;
  // A read is passed by a late line at most LatePasses times, and each pass
  // can cost three departures of the oldest read, for the late line, its
  // heir and a restart of the oldest
  localparam int unsigned LatePasses = (LateAge > 1) ? LateAge - 1 : 0;
  localparam int unsigned PassCost = 3;
  localparam int unsigned Bound = (Depth + PassCost * LatePasses) * Credit;
  // Counters are as wide as the design age
  localparam int unsigned CountW = AgeW;
  localparam logic [CountW-1:0] CountMax = '1;

  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    logic             valid;
    logic             fresh;
    opd_prio_e        prio;
    logic [QIdxW-1:0] idx;
  } expect_t;

  function automatic count_t bump(count_t value);
    return (value == CountMax) ? CountMax : value + count_t'(1);
  endfunction

  function automatic logic [AgeW-1:0] age_sum(logic [AgeW-1:0] age, count_t cycles);
    logic [AgeW:0] sum;
    sum = (AgeW + 1)'(age) + (AgeW + 1)'(cycles);
    return sum[AgeW] ? '1 : sum[AgeW-1:0];
  endfunction

  function automatic opd_age_cls_e age_class(opd_cls_e cls);
    unique case (cls)
      ClsUrgent: return AgeClsUrgent;
      ClsScrub:  return AgeClsScrub;
      default:   return AgeClsRead;
    endcase
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================

  // Outputs for the scheduler's second stage, not checked here
  logic                      war_valid;
  logic       [   QIdxW-1:0] war_idx;
  logic                      any;
  opd_prio_e                 prio;
  logic       [NumBanks-1:0] urgent_bank;
  logic       [MaxRanks-1:0] urgent_act;
  logic       [MaxRanks-1:0] urgent_rd;
  logic       [NumBanks-1:0] hit_one;
  logic       [NumBanks-1:0] hit_two;
  logic       [MaxRanks-1:0] rank_busy;
  logic                      urgent_any;
  opd_widx_t                 chain_lend;

  // Per-bank hit summary, checked against the reference
  logic       [NumBanks-1:0] hit_elig;
  opd_prio_e  [NumBanks-1:0] hit_prio;

  opd_rd_queue #(
    .Depth(Depth)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .age_thr_i       (age_thr_i),
    .urgent_first_i  (urgent_first_i),
    .ins_valid_i     (ins_valid_i),
    .ins_i           (ins_i),
    .lend_i          ('0),
    .ins_hit_i       (ins_hit_i),
    .ins_hit_fill_i  (ins_hit_fill_i),
    .free_o          (free_o),
    .pend_valid_o    (pend_valid_o),
    .pend_cls_o      (pend_cls_o),
    .pend_rar_o      (pend_rar_o),
    .cam_fwd_i       (cam_fwd_i),
    .cam_fwd_idx_i   (cam_fwd_idx_i),
    .cam_fwd_ready_i (cam_fwd_ready_i),
    .wprobe_valid_i  (wprobe_valid_i),
    .wprobe_daddr_i  (wprobe_daddr_i),
    .war_valid_o     (war_valid),
    .war_idx_o       (war_idx),
    .chain_lend_o    (chain_lend),
    .ready_i         (ready_i),
    .pick_i          (pick_i),
    .ctl_i           (ctl_i),
    .merge_done_i    (merge_done_i),
    .wq_alloc_valid_i(1'b0),
    .wq_alloc_idx_i  ('0),
    .cas_o           (cas_o),
    .miss_o          (miss_o),
    .fwd_o           (fwd_o),
    .any_o           (any),
    .prio_o          (prio),
    .urgent_bank_o   (urgent_bank),
    .urgent_act_o    (urgent_act),
    .urgent_rd_o     (urgent_rd),
    .hit_one_o       (hit_one),
    .hit_two_o       (hit_two),
    .hit_elig_o      (hit_elig),
    .hit_prio_o      (hit_prio),
    .rank_busy_o     (rank_busy),
    .urgent_any_o    (urgent_any)
  );

  // ===========================================================================
  // Picks and insertions
  // ===========================================================================

  logic             picked;
  logic [Depth-1:0] pick_vec;
  logic [QIdxW-1:0] ins_slot;
  logic [Depth-1:0] ins_vec;
  logic             cancel;

  assign picked   = (ctl_i.op == QopRead) || (ctl_i.op == QopFwd);
  assign pick_vec = picked ? (Depth'(1) << ctl_i.rq_idx) : '0;
  assign ins_slot = u_dut.ins_idx;
  assign ins_vec  = ins_valid_i ? (Depth'(1) << ins_slot) : '0;
  assign cancel   = pend_valid_o && (cam_fwd_i || pend_rar_o);

  // ===========================================================================
  // Reference entries
  // ===========================================================================

  // order_q ranks the reads by the age of their burst and written_q by their
  // write. The read written in the previous cycle is the youngest in both
  // until the end of its CAM cycle, when it moves ahead of every read whose
  // burst is younger. If it then waits for a read of its line with a younger
  // burst, that read takes its age and moves with it, just ahead of it.
  logic        [Depth-1:0] held_q;
  opd_rq_ins_t             held_ins_q  [Depth];
  logic        [ AgeW-1:0] age_q       [Depth];
  logic        [QIdxW-1:0] order_q     [Depth];
  logic        [QIdxW-1:0] written_q   [Depth];
  logic        [Depth-1:0] fwd_q;
  logic        [Depth-1:0] fwd_ready_q;
  logic        [QIdxW-1:0] fwd_idx_q   [Depth];
  logic                    last_valid_q;
  logic        [QIdxW-1:0] last_slot_q;

  logic        [  QIdxW:0] held_count;
  logic        [  QIdxW:0] kept_count;
  logic        [Depth-1:0] kept;
  logic        [Depth-1:0] pend_vec;
  logic        [Depth-1:0] dram;

  always_comb begin
    held_count = '0;
    kept_count = '0;
    for (int i = 0; i < Depth; i++) begin
      held_count += (QIdxW + 1)'(held_q[i]);
      kept_count += (QIdxW + 1)'(held_q[i] && !pick_vec[i]);
    end
  end

  assign kept     = held_q & ~pick_vec;
  assign pend_vec = last_valid_q ? (Depth'(1) << last_slot_q) : '0;
  assign dram     = held_q & ~pend_vec & ~fwd_q;

  // Same-line state, set below
  logic       [Depth-1:0] blocked;
  logic       [Depth-1:0] newest;
  logic       [QIdxW-1:0] pred      [Depth];

  // Move of the pending read and of its heir
  logic                   move;
  logic                   heir_move;
  logic       [QIdxW-1:0] heir_slot;
  logic       [Depth-1:0] heir_vec;
  logic       [Depth-1:0] marked;
  logic       [Depth-1:0] passed;
  logic       [QIdxW-1:0] order_next[Depth];

  assign move      = last_valid_q && kept[last_slot_q];
  assign heir_slot = pred[last_slot_q];
  assign heir_move = move && !cam_fwd_i && blocked[last_slot_q] && kept[heir_slot] &&
                     (age_q[heir_slot] < age_q[last_slot_q]);
  assign heir_vec  = heir_move ? (Depth'(1) << heir_slot) : '0;
  assign marked    = move ? (pend_vec | heir_vec) : '0;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      passed[i] = move && kept[i] && !marked[i] && (age_q[i] < age_q[last_slot_q]);
    end
    for (int i = 0; i < Depth; i++) begin
      order_next[i] = '0;
      for (int k = 0; k < Depth; k++) begin
        if ((k != i) && kept[k]) begin
          if (marked[k] && !marked[i]) begin
            order_next[i] += QIdxW'(passed[i]);
          end else if (marked[i] && !marked[k]) begin
            order_next[i] += QIdxW'(!passed[k]);
          end else begin
            order_next[i] += QIdxW'(order_q[k] < order_q[i]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      held_ins_q   <= '{default: opd_rq_ins_t'('0)};
      age_q        <= '{default: '0};
      order_q      <= '{default: '0};
      written_q    <= '{default: '0};
      fwd_q        <= '0;
      fwd_ready_q  <= '0;
      fwd_idx_q    <= '{default: '0};
      last_valid_q <= 1'b0;
      last_slot_q  <= '0;
    end else begin
      // Removal closes the gap in both orders
      for (int i = 0; i < Depth; i++) begin
        order_q[i] <= order_next[i];
        if (picked && held_q[ctl_i.rq_idx] && (written_q[ctl_i.rq_idx] < written_q[i])) begin
          written_q[i] <= written_q[i] - 1'b1;
        end
        if (merge_done_i.valid && (merge_done_i.idx == fwd_idx_q[i])) begin
          fwd_ready_q[i] <= 1'b1;
        end
        age_q[i] <= held_q[i] ? age_sum(age_q[i], count_t'(1)) : '0;
      end
      if (heir_move) begin
        age_q[heir_slot] <= age_sum(age_q[last_slot_q], count_t'(1));
      end
      held_q <= kept | ins_vec;

      // Forward decision one cycle after the write
      if (last_valid_q) begin
        fwd_q[last_slot_q]       <= cam_fwd_i;
        fwd_ready_q[last_slot_q] <= cam_fwd_ready_i;
        fwd_idx_q[last_slot_q]   <= cam_fwd_idx_i;
      end

      last_valid_q <= ins_valid_i;
      last_slot_q  <= ins_slot;
      if (ins_valid_i) begin
        held_ins_q[ins_slot]  <= ins_i;
        age_q[ins_slot]       <= ins_i.age;
        order_q[ins_slot]     <= kept_count[QIdxW-1:0];
        written_q[ins_slot]   <= kept_count[QIdxW-1:0];
        fwd_q[ins_slot]       <= 1'b0;
        fwd_ready_q[ins_slot] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Same-line order
  // ===========================================================================

  // An entry is blocked by any DRAM-bound read of its line written before it,
  // and pred is the last written of those.

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      blocked[i] = 1'b0;
      newest[i]  = dram[i];
      pred[i]    = '0;
      for (int j = 0; j < Depth; j++) begin
        if ((j != i) && dram[j] && same_line(held_ins_q[j].daddr, held_ins_q[i].daddr)) begin
          if (written_q[j] < written_q[i]) begin
            if (!blocked[i] || (written_q[j] > written_q[pred[i]])) begin
              pred[i] = QIdxW'(j);
            end
            blocked[i] = 1'b1;
          end else begin
            newest[i] = 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Expected candidates
  // ===========================================================================

  logic      [  Depth-1:0] cas_elig;
  logic      [  Depth-1:0] miss_elig;
  logic      [  Depth-1:0] fwd_elig;
  opd_prio_e               entry_prio [Depth];
  logic      [ GroupW-1:0] entry_group[Depth];
  logic      [        2:0] cas_key    [Depth];
  logic      [        2:0] miss_key   [Depth];
  logic      [        2:0] fwd_key    [Depth];

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      logic [BankW-1:0] bank;
      bank           = bank_index(held_ins_q[i].daddr);
      entry_prio[i]  = opd_prio_e'({u_dut.aged_q[i],
                                    (held_ins_q[i].cls == ClsUrgent) || u_dut.lent_q[i]});
      entry_group[i] = {held_ins_q[i].daddr.rank, held_ins_q[i].daddr.bg};
      cas_elig[i]    = dram[i] && !blocked[i] && u_dut.hit_q[i];
      miss_elig[i]   = dram[i] && !blocked[i] && !u_dut.hit_q[i];
      fwd_elig[i]    = held_q[i] && !pend_vec[i] && fwd_q[i] && fwd_ready_q[i];
      cas_key[i]     = {entry_prio[i], ready_i.rd[bank]};
      miss_key[i]    = {entry_prio[i], ready_i.act[bank] || ready_i.pre[bank]};
      fwd_key[i]     = {entry_prio[i], 1'b0};
    end
  end

  // Highest key first, the oldest of equal keys next. The pick of this cycle
  // empties the slot, and an empty slot takes the read being written.
  function automatic expect_t choose(logic [Depth-1:0] elig, logic [2:0] key[Depth],
                                     logic fill);
    expect_t    result;
    logic [2:0] best_key;
    result   = '0;
    best_key = '0;
    for (int i = 0; i < Depth; i++) begin
      if (elig[i] && (!result.valid || (key[i] > best_key) ||
                      ((key[i] == best_key) && (order_q[i] < order_q[result.idx])))) begin
        result.valid = 1'b1;
        result.idx   = QIdxW'(i);
        result.prio  = entry_prio[i];
        best_key     = key[i];
      end
    end
    if (result.valid && pick_vec[result.idx]) begin
      result.valid = 1'b0;
    end
    if (!result.valid && fill) begin
      result.valid = 1'b1;
      result.fresh = 1'b1;
      result.idx   = ins_slot;
      result.prio  = (ins_i.cls == ClsUrgent) ? PrioUrgent : PrioNormal;
    end
    if (!result.valid) begin
      result = '0;
    end
    return result;
  endfunction

  expect_t cas_next [NumGroups];
  expect_t miss_next[NumGroups];
  expect_t fwd_next;
  expect_t cas_q    [NumGroups];
  expect_t miss_q   [NumGroups];
  expect_t fwd_exp_q;

  // Set when a younger read is chosen over an older eligible one
  logic overtaken;

  always_comb begin
    overtaken = 1'b0;
    for (int g = 0; g < NumGroups; g++) begin
      logic [Depth-1:0] in_group;
      logic             ins_here;
      for (int i = 0; i < Depth; i++) begin
        in_group[i] = entry_group[i] == GroupW'(g);
      end
      ins_here     = ins_valid_i && ({ins_i.daddr.rank, ins_i.daddr.bg} == GroupW'(g));
      cas_next[g]  = choose(cas_elig & in_group, cas_key, ins_here && ins_hit_fill_i);
      miss_next[g] = choose(miss_elig & in_group, miss_key, ins_here && !ins_hit_fill_i);
      // A read written into the miss slot is presented as an ordinary one
      miss_next[g].fresh = 1'b0;
      for (int i = 0; i < Depth; i++) begin
        if (cas_next[g].valid && !cas_next[g].fresh && cas_elig[i] && in_group[i] &&
            (order_q[i] < order_q[cas_next[g].idx])) begin
          overtaken = 1'b1;
        end
      end
    end
    fwd_next = choose(fwd_elig, fwd_key, 1'b0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_q     <= '{default: expect_t'('0)};
      miss_q    <= '{default: expect_t'('0)};
      fwd_exp_q <= '0;
    end else begin
      cas_q     <= cas_next;
      miss_q    <= miss_next;
      fwd_exp_q <= fwd_next;
    end
  end

  // ===========================================================================
  // Expected hit summary
  // ===========================================================================

  // Each bank reports whether it holds a read that can issue its CAS, and the
  // highest class among those reads, a cycle later
  logic      [NumBanks-1:0] hit_elig_next;
  opd_prio_e [NumBanks-1:0] hit_prio_next;
  logic      [NumBanks-1:0] hit_elig_q;
  opd_prio_e [NumBanks-1:0] hit_prio_q;
  logic                     hit_summary_ok;
  logic                     aged_hit;

  always_comb begin
    hit_elig_next = '0;
    hit_prio_next = {NumBanks{PrioNormal}};
    for (int i = 0; i < Depth; i++) begin
      logic [BankW-1:0] bank;
      bank = bank_index(held_ins_q[i].daddr);
      if (cas_elig[i]) begin
        hit_elig_next[bank] = 1'b1;
        if (entry_prio[i] > hit_prio_next[bank]) begin
          hit_prio_next[bank] = entry_prio[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_elig_q <= '0;
      hit_prio_q <= {NumBanks{PrioNormal}};
    end else begin
      hit_elig_q <= hit_elig_next;
      hit_prio_q <= hit_prio_next;
    end
  end

  assign hit_summary_ok = (hit_elig == hit_elig_q) && (hit_prio == hit_prio_q);

  always_comb begin
    aged_hit = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      aged_hit |= hit_prio[b] >= PrioAged;
    end
  end

  // ===========================================================================
  // Presented candidates
  // ===========================================================================

  localparam int unsigned NumCand = 2 * NumGroups + 1;

  opd_qcand_t             cand       [NumCand];
  expect_t                cand_exp   [NumCand];
  logic       [Depth-1:0] presented;
  logic                   cands_ok;
  logic                   cands_held;
  logic                   cands_unique;

  function automatic logic same_cand(opd_qcand_t actual, expect_t expected);
    if (!expected.valid) begin
      return !actual.valid;
    end
    return actual.valid && (actual.fresh == expected.fresh) && (actual.idx == expected.idx) &&
           (actual.prio == expected.prio);
  endfunction

  // A candidate carries the payload of the read held in its slot
  function automatic logic cand_payload(opd_qcand_t actual, logic is_fwd);
    opd_rq_ins_t entry;
    if (!actual.valid) begin
      return 1'b1;
    end
    if (int'(actual.idx) >= Depth) begin
      return 1'b0;
    end
    entry = held_ins_q[actual.idx];
    return held_q[actual.idx] && (actual.daddr == entry.daddr) && (actual.port == entry.port) &&
           (actual.slot == entry.slot) && (actual.scrub == (entry.cls == ClsScrub)) &&
           (!is_fwd || (actual.widx == fwd_idx_q[actual.idx]));
  endfunction

  always_comb begin
    for (int r = 0; r < MaxRanks; r++) begin
      for (int g = 0; g < NumBg; g++) begin
        cand[r*NumBg+g]               = cas_o[r][g];
        cand[NumGroups+r*NumBg+g]     = miss_o[r][g];
        cand_exp[r*NumBg+g]           = cas_q[r*NumBg+g];
        cand_exp[NumGroups+r*NumBg+g] = miss_q[r*NumBg+g];
      end
    end
    cand[NumCand-1]     = fwd_o;
    cand_exp[NumCand-1] = fwd_exp_q;

    cands_ok     = 1'b1;
    cands_held   = 1'b1;
    cands_unique = 1'b1;
    presented    = '0;
    for (int c = 0; c < NumCand; c++) begin
      cands_ok   &= same_cand(cand[c], cand_exp[c]);
      cands_held &= cand_payload(cand[c], c == NumCand - 1);
      if (cand[c].valid) begin
        presented |= Depth'(1) << cand[c].idx;
      end
      for (int d = c + 1; d < NumCand; d++) begin
        if (cand[c].valid && cand[d].valid && (cand[c].idx == cand[d].idx)) begin
          cands_unique = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Burst-age order of candidates and picks
  // ===========================================================================

  // A read is beaten when an eligible read of its group with the same key
  // has an older burst. Candidates are chosen a cycle ahead, so the flags of
  // the choosing cycle are kept for the candidates and picks of the next.
  logic [Depth-1:0] cas_beaten;
  logic [Depth-1:0] miss_beaten;
  logic [Depth-1:0] fwd_beaten;
  logic [Depth-1:0] cas_beaten_q;
  logic [Depth-1:0] miss_beaten_q;
  logic [Depth-1:0] fwd_beaten_q;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      cas_beaten[i]  = 1'b0;
      miss_beaten[i] = 1'b0;
      fwd_beaten[i]  = 1'b0;
      for (int j = 0; j < Depth; j++) begin
        if ((j != i) && (age_q[j] > age_q[i])) begin
          if (entry_group[j] == entry_group[i]) begin
            cas_beaten[i]  |= cas_elig[j] && (cas_key[j] == cas_key[i]);
            miss_beaten[i] |= miss_elig[j] && (miss_key[j] == miss_key[i]);
          end
          fwd_beaten[i] |= fwd_elig[j] && (fwd_key[j] == fwd_key[i]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_beaten_q  <= '0;
      miss_beaten_q <= '0;
      fwd_beaten_q  <= '0;
    end else begin
      cas_beaten_q  <= cas_beaten & cas_elig;
      miss_beaten_q <= miss_beaten & miss_elig;
      fwd_beaten_q  <= fwd_beaten & fwd_elig;
    end
  end

  logic cands_by_age;
  logic pick_by_age;

  always_comb begin
    cands_by_age = 1'b1;
    for (int r = 0; r < MaxRanks; r++) begin
      for (int g = 0; g < NumBg; g++) begin
        if (cas_o[r][g].valid && !cas_o[r][g].fresh) begin
          cands_by_age &= !cas_beaten_q[cas_o[r][g].idx];
        end
        if (miss_o[r][g].valid && !miss_o[r][g].fresh) begin
          cands_by_age &= !miss_beaten_q[miss_o[r][g].idx];
        end
      end
    end
    if (fwd_o.valid) begin
      cands_by_age &= !fwd_beaten_q[fwd_o.idx];
    end
  end

  // A fresh pick is of a read that no eligible read stood against
  assign pick_by_age = !picked || pend_vec[ctl_i.rq_idx] ||
                       !((ctl_i.op == QopRead) ? cas_beaten_q[ctl_i.rq_idx] :
                                                 fwd_beaten_q[ctl_i.rq_idx]);

  // ===========================================================================
  // Cover helpers
  // ===========================================================================

  logic [Depth-1:0] was_blocked_q;
  logic [Depth-1:0] moved_ahead_q[Depth];
  logic             dependent_pick;
  logic             fresh_pick;
  logic             late_first;
  logic             heir_jump;

  // moved_ahead_q[i] holds the reads that i passed in its move
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_blocked_q <= '0;
      moved_ahead_q <= '{default: '0};
    end else begin
      was_blocked_q <= (was_blocked_q | (dram & blocked)) & ~ins_vec;
      for (int i = 0; i < Depth; i++) begin
        moved_ahead_q[i] <= ins_vec[i] ? '0 : (moved_ahead_q[i] & ~ins_vec);
      end
      if (move) begin
        moved_ahead_q[last_slot_q] <= passed;
      end
    end
  end

  // A late read is picked while a read that it passed is still eligible with
  // the same key in its group
  always_comb begin
    late_first = 1'b0;
    for (int j = 0; j < Depth; j++) begin
      if ((ctl_i.op == QopRead) && !pend_vec[ctl_i.rq_idx] && moved_ahead_q[ctl_i.rq_idx][j] &&
          held_q[j] && cas_elig[j] && (entry_group[j] == entry_group[ctl_i.rq_idx]) &&
          (cas_key[j] == cas_key[ctl_i.rq_idx])) begin
        late_first = 1'b1;
      end
    end
  end

  // An heir moves ahead of a read that it was behind
  always_comb begin
    heir_jump = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      heir_jump |= heir_move && passed[i] && (order_q[i] < order_q[heir_slot]);
    end
  end

  assign dependent_pick = (ctl_i.op == QopRead) && was_blocked_q[ctl_i.rq_idx];
  assign fresh_pick     = (ctl_i.op == QopRead) && pend_vec[ctl_i.rq_idx];

  // ===========================================================================
  // Safety checks
  // ===========================================================================

  logic ins_free;
  logic pick_held;
  logic read_in_order;
  logic fwd_pick_ready;
  logic payload_kept;
  logic order_ok;
  logic matrix_ok;
  logic entry_state_ok;
  logic pend_ok;
  logic pend_line_ok;
  logic age_match;
  logic age_order_ok;

  assign ins_free  = !ins_valid_i || ((int'(ins_slot) < Depth) && !held_q[ins_slot]);
  assign pick_held = !picked || ((int'(ctl_i.rq_idx) < Depth) && held_q[ctl_i.rq_idx]);
  assign read_in_order = (ctl_i.op != QopRead) || (!blocked[ctl_i.rq_idx] &&
      !(pend_vec[ctl_i.rq_idx] ? cam_fwd_i : fwd_q[ctl_i.rq_idx]));
  assign fwd_pick_ready = (ctl_i.op != QopFwd) || (!pend_vec[ctl_i.rq_idx] &&
      fwd_q[ctl_i.rq_idx] && fwd_ready_q[ctl_i.rq_idx]);
  assign pend_ok = (pend_valid_o == last_valid_q) && (!last_valid_q ||
      ((u_dut.pend_idx_q == last_slot_q) && (int'(last_slot_q) < Depth) && held_q[last_slot_q] &&
       ((QIdxW + 1)'(order_q[last_slot_q]) == held_count - 1'b1) &&
       ((QIdxW + 1)'(written_q[last_slot_q]) == held_count - 1'b1) && pend_line_ok &&
       (u_dut.pend_cls_q == held_ins_q[last_slot_q].cls) &&
       (u_dut.pend_age_q == held_ins_q[last_slot_q].age) &&
       (age_q[last_slot_q] == held_ins_q[last_slot_q].age)));

  // The line compare of the pending read, registered at its insertion
  always_comb begin
    pend_line_ok = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      if (held_q[i] && !pend_vec[i]) begin
        pend_line_ok &= u_dut.pend_line_q[i] ==
                        same_line(held_ins_q[i].daddr, held_ins_q[last_slot_q].daddr);
      end
    end
  end

  always_comb begin
    payload_kept   = 1'b1;
    order_ok       = 1'b1;
    matrix_ok      = 1'b1;
    entry_state_ok = 1'b1;
    age_match      = 1'b1;
    age_order_ok   = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      matrix_ok &= !u_dut.older[i][i];
      if (held_q[i]) begin
        age_match &= u_dut.age_q[i] == age_q[i];
        payload_kept &= (u_dut.daddr_q[i] == held_ins_q[i].daddr) &&
                        (u_dut.cls_q[i] == held_ins_q[i].cls) &&
                        (u_dut.port_q[i] == held_ins_q[i].port) &&
                        (u_dut.slot_q[i] == held_ins_q[i].slot);
        order_ok &= ((QIdxW + 1)'(order_q[i]) < held_count) &&
                    ((QIdxW + 1)'(written_q[i]) < held_count);
        for (int j = 0; j < Depth; j++) begin
          if ((j != i) && held_q[j]) begin
            order_ok  &= (order_q[i] != order_q[j]) && (written_q[i] != written_q[j]);
            matrix_ok &= u_dut.older[i][j] == (order_q[j] < order_q[i]);
            // No read of the design sits behind a read of a younger burst
            if (!pend_vec[i] && !pend_vec[j] && u_dut.older[i][j]) begin
              age_order_ok &= age_q[j] >= age_q[i];
            end
          end
        end

        // Forward and same-line state of the design
        if (pend_vec[i]) begin
          entry_state_ok &= !u_dut.fwd_q[i] && !u_dut.fwd_ready_q[i] && !u_dut.rar_q[i] &&
                            !u_dut.newest_q[i];
        end else begin
          entry_state_ok &= (u_dut.fwd_q[i] == fwd_q[i]) &&
                            (u_dut.rar_q[i] == (dram[i] && blocked[i])) &&
                            (u_dut.newest_q[i] == newest[i]);
          if (fwd_q[i]) begin
            entry_state_ok &= (u_dut.fwd_idx_q[i] == fwd_idx_q[i]) &&
                              (u_dut.fwd_ready_q[i] == fwd_ready_q[i]);
          end
          if (dram[i] && blocked[i]) begin
            entry_state_ok &= u_dut.rar_idx_q[i] == pred[i];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Fair environment and starvation bound
  // ===========================================================================

  typedef logic [3:0] gap_t;
  typedef logic [7:0] pass_t;
  typedef logic [7:0] budget_t;

  gap_t   [NumBanks-1:0] ready_gap_q;
  gap_t                  merge_wait_q[Depth];
  count_t                wait_q      [Depth];
  count_t                idle_q;
  count_t                stay_q;
  count_t                settled_q;
  pass_t                 pass_q;
  budget_t               budget_q    [Depth];
  logic   [    AgeW-1:0] base_q      [Depth];
  logic   [   Depth-1:0] heir_q;
  logic   [   Depth-1:0] aged_ref_q;

  logic   [   Depth-1:0] oldest;
  logic   [   QIdxW-1:0] oldest_idx;
  logic                  settled;
  logic   [   BankW-1:0] oldest_bank;

  always_comb begin
    oldest_idx = '0;
    for (int i = 0; i < Depth; i++) begin
      oldest[i] = held_q[i] && (order_q[i] == '0);
      if (oldest[i]) begin
        oldest_idx = QIdxW'(i);
      end
    end
    oldest_bank = bank_index(held_ins_q[oldest_idx].daddr);
  end

  // The oldest read is settled once it is aged and eligible, and stays so
  assign settled = |(oldest & u_dut.aged_q & (cas_elig | miss_elig | fwd_elig));

  // The oldest read is restarted when it leaves or a late read or its heir
  // moves ahead of it. budget_q counts the departures of the oldest that a
  // read may wait for, one per read ahead of it at its move, and per pass
  // one for each read that moves ahead of it and one because the pass can
  // also restart the oldest.
  logic restart;

  assign restart = !(|held_q) || (|(oldest & pick_vec)) ||
                   (move && (order_next[last_slot_q] == '0)) ||
                   (heir_move && (order_next[heir_slot] == '0) && !oldest[heir_slot]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_gap_q  <= '0;
      merge_wait_q <= '{default: '0};
      wait_q       <= '{default: '0};
      pass_q       <= '0;
      idle_q       <= '0;
      stay_q       <= '0;
      settled_q    <= '0;
      budget_q     <= '{default: '0};
      base_q       <= '{default: '0};
      heir_q       <= '0;
      aged_ref_q   <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (ready_i.rd[b] && (ready_i.act[b] || ready_i.pre[b])) begin
          ready_gap_q[b] <= '0;
        end else if (ready_gap_q[b] != '1) begin
          ready_gap_q[b] <= ready_gap_q[b] + 1'b1;
        end
      end
      for (int i = 0; i < Depth; i++) begin
        if (!(held_q[i] && !pend_vec[i] && fwd_q[i] && !fwd_ready_q[i])) begin
          merge_wait_q[i] <= '0;
        end else if (merge_wait_q[i] != '1) begin
          merge_wait_q[i] <= merge_wait_q[i] + 1'b1;
        end
        wait_q[i] <= held_q[i] ? bump(wait_q[i]) : '0;
        if (ins_vec[i]) begin
          wait_q[i] <= '0;
        end

        if (ins_vec[i]) begin
          budget_q[i] <= budget_t'(kept_count);
        end else if (move && pend_vec[i]) begin
          budget_q[i] <= budget_t'(order_next[i]) + budget_t'(restart);
        end else if (passed[i]) begin
          budget_q[i] <= budget_q[i] + budget_t'(2) +
                         budget_t'(heir_move && (order_q[heir_slot] > order_q[i]));
        end

        // The age of a line at its write, or the age that gives the age of
        // an heir after its wait. The aging flag lags the age by a cycle.
        if (ins_vec[i]) begin
          base_q[i] <= ins_i.age;
        end else if (heir_vec[i]) begin
          base_q[i] <= age_q[last_slot_q] - wait_q[i];
        end
        aged_ref_q[i] <= !ins_vec[i] && held_q[i] &&
                         (age_q[i] >= age_thr_i[age_class(held_ins_q[i].cls)]);
      end
      heir_q <= heir_vec;

      // The oldest read
      if (restart) begin
        idle_q    <= '0;
        stay_q    <= '0;
        settled_q <= '0;
        pass_q    <= '0;
      end else begin
        idle_q    <= (|(oldest & presented)) ? '0 : bump(idle_q);
        stay_q    <= bump(stay_q);
        settled_q <= settled ? bump(settled_q) : '0;
        if ((|(oldest & presented)) && (pass_q != '1)) begin
          pass_q <= pass_q + 1'b1;
        end
      end
    end
  end

  logic [Depth-1:0] class_ok;
  logic [Depth-1:0] age_ok;
  logic [Depth-1:0] merge_ok;
  logic [Depth-1:0] fair_state;
  logic             ready_fair;
  logic             merge_fair;
  logic [Depth-1:0] credit_ok;
  logic [Depth-1:0] in_time;
  logic [Depth-1:0] late_ok;
  int unsigned      room        [Depth];

  always_comb begin
    ready_fair = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      ready_fair &= ready_gap_q[b] < gap_t'(ReadyGap);
    end
    merge_fair = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      merge_fair &= merge_wait_q[i] < gap_t'(MergeWait);

      // Passes still open to late reads, which end once the read is LateAge
      // cycles old
      room[i] = (32'(base_q[i]) + 1 >= LateAge) ? 0 : LateAge - 1 - 32'(base_q[i]);
      if (32'(wait_q[i]) < room[i] + 1) begin
        room[i] = (wait_q[i] == '0) ? 0 : 32'(wait_q[i]) - 1;
      end

      // Each earlier departure of the oldest took less than Credit cycles
      credit_ok[i] = !held_q[i] || ((order_q[i] <= budget_q[i]) &&
          (32'(budget_q[i]) < Depth + PassCost * room[i]) && (32'(wait_q[i]) <=
          (32'(budget_q[i]) - 32'(order_q[i])) * Credit + 32'(stay_q)));
      in_time[i] = !held_q[i] || (32'(wait_q[i]) < Bound);

      // Class, age, aging and merge wait
      class_ok[i] = (held_ins_q[i].cls != ClsUrgent) && !u_dut.lent_q[i] &&
                    (u_dut.age_cls_q[i] == age_class(held_ins_q[i].cls));
      if (Urgent) begin
        class_ok[i] = (held_ins_q[i].cls == ClsUrgent) && (u_dut.age_cls_q[i] == AgeClsUrgent);
      end
      age_ok[i] = (age_q[i] == age_sum(base_q[i], wait_q[i])) &&
                  (pend_vec[i] == (wait_q[i] == '0)) && (u_dut.aged_q[i] == aged_ref_q[i]) &&
                  (heir_q[i] || (u_dut.aged_q[i] == ((wait_q[i] != '0) &&
                   (age_sum(base_q[i], wait_q[i] - 1'b1) >=
                    age_thr_i[age_class(held_ins_q[i].cls)]))));
      if (pend_vec[i]) begin
        age_ok[i] &= base_q[i] == held_ins_q[i].age;
      end
      late_ok[i] = 32'(base_q[i]) <= LateAge;
      merge_ok[i] = (merge_wait_q[i] == '0) || (count_t'(merge_wait_q[i]) == wait_q[i] - 1'b1);
      if (!pend_vec[i] && fwd_q[i] && !fwd_ready_q[i]) begin
        merge_ok[i] = count_t'(merge_wait_q[i]) == wait_q[i] - 1'b1;
      end
      fair_state[i] = !held_q[i] || (class_ok[i] && age_ok[i] && merge_ok[i] && late_ok[i]);
    end
  end

  // Once settled, the oldest read is selected in every cycle its bank is
  // ready, so it goes unpresented for less than ReadyGap cycles. Before, it
  // is younger than Settle cycles.
  logic oldest_counts;
  logic oldest_young;
  logic oldest_shown;
  logic oldest_gap;
  logic stay_credit;
  gap_t gap;

  assign gap = ready_gap_q[oldest_bank];
  assign oldest_counts = (idle_q <= stay_q) && (stay_q <= wait_q[oldest_idx]) &&
                         (32'(stay_q) <= 32'(settled_q) + Settle + 1) &&
                         (settled_q <= stay_q);
  assign oldest_young = settled || (wait_q[oldest_idx] <= count_t'(Settle));
  assign oldest_shown = !((settled_q != '0) && (gap == '0)) || (|(oldest & presented));
  assign oldest_gap = ((gap == '0) || (settled_q <= count_t'(gap)) ||
                       (idle_q < count_t'(gap))) &&
                      ((gap != '0) || (settled_q <= count_t'(ReadyGap)) ||
                       (idle_q < count_t'(ReadyGap)));
  assign stay_credit = 32'(stay_q) <= 32'(pass_q) * IdleBound + 32'(idle_q);

  // The scheduler picks the oldest read by its Passes-th presentation
  logic pass_fair;

  assign pass_fair = !(|held_q) || (pass_q < pass_t'(Passes));

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The scheduler picks a presented CAS or forward candidate and never a
  // fresh read that its CAM withdraws.
  logic pick_legal;
  logic fwd_legal;
  logic hit_legal;
  logic ins_legal;
  logic late_legal;
  logic line_order_ok;
  logic fair_config;

  always_comb begin
    pick_legal = 1'b0;
    for (int r = 0; r < MaxRanks; r++) begin
      for (int g = 0; g < NumBg; g++) begin
        if (cas_o[r][g].valid && (cas_o[r][g].idx == ctl_i.rq_idx) &&
            !(cas_o[r][g].fresh && cancel)) begin
          pick_legal = 1'b1;
        end
      end
    end
    if (ctl_i.op == QopFwd) begin
      pick_legal = fwd_o.valid && (fwd_o.idx == ctl_i.rq_idx);
    end else if (ctl_i.op != QopRead) begin
      pick_legal = 1'b1;
    end
  end

  assign fwd_legal = !cam_fwd_i || (pend_valid_o && (pend_cls_o != ClsScrub));
  assign hit_legal = ins_hit_i == row_hit_next(ins_i.daddr, ins_hit_fill_i, pick_i);
  // Port lends are outside these proofs. The age of a line is the age of its
  // AR, and any age can be reached, so ins_i.age is free here.
  assign ins_legal = (ins_i.cls inside {ClsNormal, ClsUrgent, ClsScrub}) &&
                     (!ins_valid_i || (free_o != '0));

  // The starvation bound needs two limits on late lines. Every AR is stamped
  // when the port accepts it, and each of its lines reaches the queue at most
  // LateAge cycles after that stamp, so a held read can be passed only in its
  // first LateAge cycles, by at most LatePasses lines. In the CAM cycle of a
  // read that is not forwarded, every held DRAM read of its line other than
  // the one it waits for also has a burst at least as old. The heir moves
  // with the read, but the reads that the heir waits for do not, so without
  // the second limit the oldest read can wait for a younger read of its line
  // that the pick rule below never forces out.
  always_comb begin
    late_legal = !ins_valid_i || (32'(ins_i.age) <= LateAge);
    for (int j = 0; j < Depth; j++) begin
      if (move && !cam_fwd_i && kept[j] && dram[j] && (QIdxW'(j) != heir_slot) &&
          same_line(held_ins_q[j].daddr, held_ins_q[last_slot_q].daddr) &&
          (age_q[j] < age_q[last_slot_q])) begin
        late_legal = 1'b0;
      end
    end
  end

  // DRAM reads of one line keep their write order
  always_comb begin
    line_order_ok = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      for (int j = 0; j < Depth; j++) begin
        if ((j != i) && dram[i] && dram[j] && (written_q[j] < written_q[i]) &&
            same_line(held_ins_q[j].daddr, held_ins_q[i].daddr)) begin
          line_order_ok &= order_q[j] < order_q[i];
        end
      end
    end
  end

  assign fair_config = ((ins_i.cls == ClsUrgent) == Urgent) &&
                       (age_thr_i[AgeClsRead] <= AgeW'(ThrMax)) &&
                       (age_thr_i[AgeClsScrub] <= AgeW'(ThrMax)) &&
                       (!Urgent || (age_thr_i[AgeClsUrgent] <= AgeW'(ThrMax)));

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  logic                 started_q = 1'b0;
  logic [3:0][AgeW-1:0] age_thr_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    age_thr_q <= age_thr_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (pick_legal);
      assume (fwd_legal);
      assume (hit_legal);
      assume (ins_legal);
      if (Fair) begin
        assume (fair_config);
        assume (ready_fair);
        assume (merge_fair);
        assume (age_thr_i == age_thr_q);
        assume (late_legal);
        if (Passes != 0) begin
          assume (pass_fair);
        end
      end
    end
  end

  // Nothing lost
  a_ins_free :
  assert property (@(posedge clk_i) !rst_ni || ins_free);
  a_valid_match :
  assert property (@(posedge clk_i) !rst_ni || (u_dut.valid_q == held_q));
  a_payload_kept :
  assert property (@(posedge clk_i) !rst_ni || payload_kept);

  // Nothing duplicated
  a_pick_held :
  assert property (@(posedge clk_i) !rst_ni || pick_held);
  a_cands_held :
  assert property (@(posedge clk_i) !rst_ni || cands_held);
  a_cands_unique :
  assert property (@(posedge clk_i) !rst_ni || cands_unique);
  a_free_count :
  assert property (@(posedge clk_i) !rst_ni || (free_o == (QIdxW + 1)'(Depth) - held_count));

  // Order
  a_read_in_order :
  assert property (@(posedge clk_i) !rst_ni || read_in_order);
  a_fwd_pick_ready :
  assert property (@(posedge clk_i) !rst_ni || fwd_pick_ready);
  a_cands_ordered :
  assert property (@(posedge clk_i) !rst_ni || cands_ok);
  a_cands_by_age :
  assert property (@(posedge clk_i) !rst_ni || cands_by_age);
  a_pick_by_age :
  assert property (@(posedge clk_i) !rst_ni || pick_by_age);
  a_age_order :
  assert property (@(posedge clk_i) !rst_ni || age_order_ok);
  a_hit_summary :
  assert property (@(posedge clk_i) !rst_ni || hit_summary_ok);

  // No port lend reaches the queue here
  a_no_lend :
  assert property (@(posedge clk_i) !rst_ni || (u_dut.lend_q == '0));

  // Reference state
  a_order :
  assert property (@(posedge clk_i) !rst_ni || order_ok);
  a_matrix :
  assert property (@(posedge clk_i) !rst_ni || matrix_ok);
  a_entry_state :
  assert property (@(posedge clk_i) !rst_ni || entry_state_ok);
  a_pend :
  assert property (@(posedge clk_i) !rst_ni || pend_ok);
  a_age :
  assert property (@(posedge clk_i) !rst_ni || age_match);

  // No starvation
  if (Fair) begin : g_fair
    a_fair_state :
    assert property (@(posedge clk_i) !rst_ni || (&fair_state));
    a_line_order :
    assert property (@(posedge clk_i) !rst_ni || line_order_ok);
    // Every read of the fair environment has one class, so none is lent later
    a_no_rar_lend :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.rar_lend_q);
    a_oldest_counts :
    assert property (@(posedge clk_i) !rst_ni || !(|held_q) || oldest_counts);
    a_oldest_young :
    assert property (@(posedge clk_i) !rst_ni || !(|held_q) || oldest_young);
    a_oldest_shown :
    assert property (@(posedge clk_i) !rst_ni || !(|held_q) || oldest_shown);
    a_oldest_gap :
    assert property (@(posedge clk_i) !rst_ni || !(|held_q) || oldest_gap);
    a_oldest_presented :
    assert property (@(posedge clk_i) !rst_ni || !(|held_q) || (idle_q < count_t'(IdleBound)));
  end
  if (Fair && (Passes != 0)) begin : g_bound
    a_stay_credit :
    assert property (@(posedge clk_i) !rst_ni || !(|held_q) || stay_credit);
    a_credit :
    assert property (@(posedge clk_i) !rst_ni || (&credit_ok));
    a_picked_in_time :
    assert property (@(posedge clk_i) !rst_ni || (&in_time));
  end

  // Reachability
  c_full :
  cover property (@(posedge clk_i) rst_ni && (free_o == '0));
  c_fresh_pick :
  cover property (@(posedge clk_i) rst_ni && fresh_pick);
  c_fwd_pick :
  cover property (@(posedge clk_i) rst_ni && (ctl_i.op == QopFwd));
  c_dependent_pick :
  cover property (@(posedge clk_i) rst_ni && dependent_pick);
  c_overtaken :
  cover property (@(posedge clk_i) rst_ni && overtaken);
  c_aged_hit :
  cover property (@(posedge clk_i) rst_ni && aged_hit);
  c_late_pass :
  cover property (@(posedge clk_i) rst_ni && (|passed));
  c_late_first :
  cover property (@(posedge clk_i) rst_ni && late_first);
  c_heir :
  cover property (@(posedge clk_i) rst_ni && heir_jump);
  if (Fair && (Passes != 0)) begin : g_bound_cover
    c_passed_over :
    cover property (@(posedge clk_i) rst_ni && (|(oldest & pick_vec)) && (pass_q >= pass_t'(2)));
    c_late_pick :
    cover property (@(posedge clk_i) rst_ni && picked && (wait_q[ctl_i.rq_idx] >= count_t'(6)));
    c_oldest_idle :
    cover property (@(posedge clk_i) rst_ni && (idle_q >= count_t'(3)));
  end
`else
  a_env_pick_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_legal);
  a_env_fwd_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_legal);
  a_env_hit_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_legal);
  a_env_ins_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins_legal);

  a_ins_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins_valid_i |-> ins_free);
  a_valid_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.valid_q == held_q);
  a_payload_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) payload_kept);

  a_pick_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) picked |-> pick_held);
  a_cands_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cands_held);
  a_cands_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cands_unique);
  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_o == (QIdxW + 1)'(Depth) - held_count);

  a_read_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctl_i.op == QopRead) |-> read_in_order);
  a_fwd_pick_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctl_i.op == QopFwd) |-> fwd_pick_ready);
  a_cands_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cands_ok);
  a_cands_by_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cands_by_age);
  a_pick_by_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_by_age);
  a_age_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_order_ok);
  a_hit_summary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_summary_ok);

  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);
  a_matrix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) matrix_ok);
  a_entry_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_state_ok);
  a_pend :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_ok);
  a_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_match);

  if (Fair) begin : g_fair
    a_env_fair_config :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fair_config);
    a_env_ready_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ready_fair);
    a_env_merge_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) merge_fair);
    a_env_thr_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(age_thr_i));
    a_env_late_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni) late_legal);

    a_fair_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni) &fair_state);
    a_line_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) line_order_ok);
    a_oldest_counts :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (|held_q) |-> oldest_counts);
    a_oldest_young :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (|held_q) |-> oldest_young);
    a_oldest_shown :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (|held_q) |-> oldest_shown);
    a_oldest_gap :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (|held_q) |-> oldest_gap);
    a_oldest_presented :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|held_q) |-> (idle_q < count_t'(IdleBound)));
  end
  if (Fair && (Passes != 0)) begin : g_bound
    a_env_pass_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pass_fair);

    a_stay_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (|held_q) |-> stay_credit);
    a_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) &credit_ok);
    a_picked_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) &in_time);
  end

  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free_o == '0);
  c_fresh_pick :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fresh_pick);
  c_fwd_pick :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctl_i.op == QopFwd);
  c_dependent_pick :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dependent_pick);
  c_overtaken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) overtaken);
  c_aged_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aged_hit);
  c_late_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |passed);
  c_late_first :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_first);
  c_heir :
  cover property (@(posedge clk_i) disable iff (!rst_ni) heir_jump);
  if (Fair && (Passes != 0)) begin : g_bound_cover
    c_passed_over :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      (|(oldest & pick_vec)) && (pass_q >= pass_t'(2)));
    c_late_pick :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      picked && (wait_q[ctl_i.rq_idx] >= count_t'(6)));
    c_oldest_idle :
    cover property (@(posedge clk_i) disable iff (!rst_ni) idle_q >= count_t'(3));
  end
`endif

endmodule
