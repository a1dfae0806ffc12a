// =============================================================================
// opd_rd_queue_tb.sv : random scheduler around the read queue harness
// =============================================================================

// Stimulus is applied on the falling edge from the registered outputs of
// the queue. With Fair set, the scheduler keeps the fairness rules of the
// harness and passes the oldest read over as often as they allow.
module opd_rd_queue_tb
  import opd_pkg::*;
#(
  parameter int unsigned Depth  = RdqDepth,
  parameter bit          Fair   = 1'b0,
  parameter int unsigned Passes = 0,
  parameter bit          Urgent = 1'b0
);

  localparam int unsigned ThrMax = 3;
  localparam int unsigned ReadyGap = 3;
  localparam int unsigned MergeWait = 3;
  localparam int unsigned LateAge = 8;
  localparam int unsigned NumCand = NumGroups + 1;

  logic                       clk_i = 1'b0;
  logic                       rst_ni = 1'b0;
  logic           [3:0][AgeW-1:0] age_thr_i;
  logic           [     3:0] urgent_first_i;
  logic                       ins_valid_i;
  opd_rq_ins_t                ins_i;
  logic                       ins_hit_i;
  logic                       ins_hit_fill_i;
  logic                       cam_fwd_i;
  logic           [QIdxW-1:0] cam_fwd_idx_i;
  logic                       cam_fwd_ready_i;
  logic                       wprobe_valid_i;
  opd_daddr_t                 wprobe_daddr_i;
  opd_ready_t                 ready_i;
  opd_bundle_t                pick_i;
  opd_sched_ctl_t             ctl_i;
  opd_widx_t                  merge_done_i;
  logic           [  QIdxW:0] free_o;
  logic                       pend_valid_o;
  opd_cls_e                   pend_cls_o;
  logic                       pend_rar_o;
  opd_qcand_grp_t             cas_o;
  opd_qcand_grp_t             miss_o;
  opd_qcand_t                 fwd_o;

  opd_rd_queue_harness #(
    .Depth    (Depth),
    .Fair     (Fair),
    .ThrMax   (ThrMax),
    .ReadyGap (ReadyGap),
    .MergeWait(MergeWait),
    .Passes   (Passes),
    .Urgent   (Urgent),
    .LateAge  (LateAge)
  ) u_harness (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .age_thr_i      (age_thr_i),
    .urgent_first_i (urgent_first_i),
    .ins_valid_i    (ins_valid_i),
    .ins_i          (ins_i),
    .ins_hit_i      (ins_hit_i),
    .ins_hit_fill_i (ins_hit_fill_i),
    .cam_fwd_i      (cam_fwd_i),
    .cam_fwd_idx_i  (cam_fwd_idx_i),
    .cam_fwd_ready_i(cam_fwd_ready_i),
    .wprobe_valid_i (wprobe_valid_i),
    .wprobe_daddr_i (wprobe_daddr_i),
    .ready_i        (ready_i),
    .pick_i         (pick_i),
    .ctl_i          (ctl_i),
    .merge_done_i   (merge_done_i),
    .free_o         (free_o),
    .pend_valid_o   (pend_valid_o),
    .pend_cls_o     (pend_cls_o),
    .pend_rar_o     (pend_rar_o),
    .cas_o          (cas_o),
    .miss_o         (miss_o),
    .fwd_o          (fwd_o)
  );

  always #5 clk_i = ~clk_i;

  // ===========================================================================
  // Random helpers
  // ===========================================================================

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic opd_daddr_t random_daddr();
    opd_daddr_t daddr;
    daddr      = '0;
    daddr.rank = RankW'($urandom % 2);
    daddr.bg   = BgW'($urandom % 4);
    daddr.ba   = BaW'($urandom % 2);
    daddr.row  = RowW'($urandom % 3);
    daddr.col  = ColLineW'($urandom % 3);
    return daddr;
  endfunction

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  int unsigned cycles;
  int unsigned inserted;
  int unsigned read_picks;
  int unsigned fwd_picks;
  int unsigned fresh_picks;
  int unsigned late_passes;
  int unsigned heirs;
  int unsigned heir_jumps;
  int unsigned longest_wait;

  always @(posedge clk_i) begin
    if (rst_ni && (|u_harness.passed)) begin
      late_passes++;
    end
    if (rst_ni && u_harness.heir_move) begin
      heirs++;
    end
    if (rst_ni && u_harness.heir_jump) begin
      heir_jumps++;
    end
  end

  task automatic drive();
    logic                   cancel;
    int                     best;
    int unsigned            options;
    opd_qcand_t             chosen;
    logic       [QIdxW-1:0] oldest;
    logic                   serve;
    logic                   picked_now;
    logic                   pend_of_line;

    // Readiness
    ready_i = '0;
    for (int b = 0; b < NumBanks; b++) begin
      ready_i.rd[b]  = chance(50);
      ready_i.act[b] = chance(50);
      ready_i.pre[b] = chance(30);
      if (Fair && (u_harness.ready_gap_q[b] >= 4'(ReadyGap - 1))) begin
        ready_i.rd[b]  = 1'b1;
        ready_i.act[b] = 1'b1;
      end
    end
    ready_i.wr = NumBanks'({$urandom, $urandom});

    // CAM result of the read written last cycle
    cam_fwd_i       = pend_valid_o && (pend_cls_o != ClsScrub) && chance(30);
    cam_fwd_idx_i   = Fair ? '0 : QIdxW'($urandom % 4);
    cam_fwd_ready_i = chance(40);
    cancel          = pend_valid_o && (cam_fwd_i || pend_rar_o);

    // Merge completion
    merge_done_i = '0;
    if (chance(30)) begin
      merge_done_i.valid = 1'b1;
      merge_done_i.idx   = Fair ? '0 : QIdxW'($urandom % 4);
    end
    if (Fair) begin
      for (int i = 0; i < Depth; i++) begin
        if (u_harness.merge_wait_q[i] >= 4'(MergeWait - 2)) begin
          merge_done_i.valid = 1'b1;
          merge_done_i.idx   = '0;
        end
      end
    end

    // CAS pick
    oldest = '0;
    for (int i = 0; i < Depth; i++) begin
      if (u_harness.oldest[i]) begin
        oldest = QIdxW'(i);
      end
    end
    // It passes the oldest read over until its last allowed presentation
    serve = Fair && ((int'(u_harness.pass_q) + 1 >= Passes) || chance(30));
    best = -1;
    options = 0;
    for (int c = 0; c < NumCand; c++) begin
      opd_qcand_t cand;
      cand = (c == NumGroups) ? fwd_o : cas_o[c/NumBg][c%NumBg];
      if (cand.valid && !((c != NumGroups) && cand.fresh && cancel)) begin
        options++;
        if ((serve && (cand.idx == oldest)) || (best < 0) || (($urandom % options) == 0)) begin
          if (!(serve && (best >= 0) && (chosen.idx == oldest))) begin
            best   = c;
            chosen = cand;
          end
        end
      end
    end
    ctl_i = '0;
    ctl_i.wq_idx = QIdxW'($urandom);
    ctl_i.write_mode = chance(20);
    if ((best >= 0) && (serve || chance(50))) begin
      ctl_i.op = (best == NumGroups) ? QopFwd : QopRead;
      ctl_i.rq_idx = chosen.idx;
      if (ctl_i.op == QopFwd) begin
        fwd_picks++;
      end else begin
        read_picks++;
        if (u_harness.pend_vec[chosen.idx]) begin
          fresh_picks++;
        end
      end
      if (int'(u_harness.wait_q[chosen.idx]) > longest_wait) begin
        longest_wait = int'(u_harness.wait_q[chosen.idx]);
      end
    end else if (!Fair && chance(10)) begin
      ctl_i.op     = chance(50) ? QopRmw : QopWrite;
      ctl_i.rq_idx = QIdxW'($urandom);
    end
    picked_now = (ctl_i.op == QopRead) || (ctl_i.op == QopFwd);

    // Bank commands. The fair scheduler never closes the row of the oldest
    // read for another read.
    pick_i = '0;
    if (ctl_i.op != QopNone) begin
      pick_i.cas.valid = (ctl_i.op == QopRead) || (ctl_i.op == QopFwd);
      pick_i.cas.kind  = (ctl_i.op == QopFwd) ? CasFwd : CasRd;
      pick_i.cas.daddr = chosen.daddr;
      pick_i.cas.ap    = !Fair && chance(20);
    end
    // A miss needs two more presentations before its CAS
    serve = Fair && ((int'(u_harness.pass_q) + 3 >= Passes) || chance(30));
    best = -1;
    options = 0;
    for (int c = 0; c < NumGroups; c++) begin
      opd_qcand_t cand;
      logic       keeps_row;
      cand = miss_o[c/NumBg][c%NumBg];
      keeps_row = (bank_index(cand.daddr) != bank_index(u_harness.held_ins_q[oldest].daddr)) ||
                  (cand.daddr.row == u_harness.held_ins_q[oldest].daddr.row);
      if (cand.valid && (!Fair || keeps_row)) begin
        options++;
        if ((serve && (cand.idx == oldest)) || (best < 0) || (($urandom % options) == 0)) begin
          if (!(serve && (best >= 0) && (chosen.idx == oldest))) begin
            best   = c;
            chosen = cand;
          end
        end
      end
    end
    if ((best >= 0) && (serve || chance(40))) begin
      pick_i.act.valid = 1'b1;
      pick_i.act.daddr = chosen.daddr;
    end else if (!Fair && chance(10)) begin
      pick_i.act.valid = 1'b1;
      pick_i.act.daddr = random_daddr();
    end
    if (!Fair && chance(8)) begin
      opd_daddr_t bank;
      bank = random_daddr();
      pick_i.mc.cmd = chance(80) ? McPre : McPrea;
      pick_i.mc.rank = bank.rank;
      pick_i.mc.bg = bank.bg;
      pick_i.mc.ba = bank.ba;
    end

    // New read
    ins_valid_i = (free_o != '0) && chance(60);
    ins_i = '0;
    ins_i.daddr = random_daddr();
    // Reuse the line of a held read, so that chains of one line form
    if (chance(25)) begin
      int unsigned other;
      other = $urandom % Depth;
      if (u_harness.held_q[other]) begin
        ins_i.daddr = u_harness.held_ins_q[other].daddr;
      end
    end
    ins_i.port = PortW'($urandom);
    ins_i.slot = RobIdxW'($urandom);
    if (Urgent) begin
      ins_i.cls = ClsUrgent;
    end else if (chance(15)) begin
      ins_i.cls = ClsScrub;
    end else if (!Fair && chance(15)) begin
      ins_i.cls = ClsUrgent;
    end else begin
      ins_i.cls = ClsNormal;
    end
    ins_i.age = AgeW'($urandom % (LateAge + 1));
    if (!Fair && chance(5)) begin
      ins_i.age = chance(50) ? '1 : AgeW'($urandom);
    end
    // The fair scheduler writes no line older than a held read of its line,
    // except the read that it will wait for. That is the pending read when
    // it is of the line, and otherwise the newest DRAM read of the line.
    if (Fair) begin
      pend_of_line = u_harness.last_valid_q &&
                     same_line(u_harness.held_ins_q[u_harness.last_slot_q].daddr, ins_i.daddr);
      for (int i = 0; i < Depth; i++) begin
        if (u_harness.held_q[i] && !(picked_now && (ctl_i.rq_idx == QIdxW'(i))) &&
            same_line(u_harness.held_ins_q[i].daddr, ins_i.daddr) &&
            !(pend_of_line ? u_harness.pend_vec[i] : u_harness.newest[i]) &&
            (ins_i.age > u_harness.age_q[i])) begin
          ins_i.age = u_harness.age_q[i];
        end
      end
    end
    ins_hit_fill_i = chance(50);
    ins_hit_i = row_hit_next(ins_i.daddr, ins_hit_fill_i, pick_i);
    if (ins_valid_i) begin
      inserted++;
    end

    // Write probe
    wprobe_valid_i = chance(30);
    wprobe_daddr_i = random_daddr();
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    int unsigned limit;
    int unsigned seed;
    if (!$value$plusargs("CYCLES=%d", limit)) begin
      limit = 20000;
    end
    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
    end
    for (int c = 0; c < 4; c++) begin
      age_thr_i[c] = AgeW'($urandom % (ThrMax + 1));
    end
    if (!Fair) begin
      age_thr_i[AgeClsUrgent] = AgeW'($urandom % 8);
      age_thr_i[AgeClsRead]   = AgeW'($urandom % 24);
      age_thr_i[AgeClsScrub]  = AgeW'($urandom % 24);
    end
    urgent_first_i = 4'($urandom);
    ins_valid_i    = 1'b0;
    ins_i          = '0;
    ins_hit_i      = 1'b0;
    ins_hit_fill_i = 1'b0;
    cam_fwd_i      = 1'b0;
    cam_fwd_idx_i  = '0;
    cam_fwd_ready_i = 1'b0;
    wprobe_valid_i = 1'b0;
    wprobe_daddr_i = '0;
    ready_i        = '0;
    pick_i         = '0;
    ctl_i          = '0;
    merge_done_i   = '0;

    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (cycles = 0; cycles < limit; cycles++) begin
      drive();
      @(negedge clk_i);
    end

    $write("inserted %0d, reads %0d (fresh %0d), forwards %0d, ", inserted, read_picks,
           fresh_picks, fwd_picks);
    $display("late passes %0d, heirs %0d (past a read %0d), longest wait %0d", late_passes, heirs,
             heir_jumps, longest_wait);
    if ((read_picks == 0) || (fwd_picks == 0) || (fresh_picks == 0) || (late_passes == 0) ||
        (heir_jumps == 0)) begin
      $display("FAIL rd_queue: stimulus did not reach every pick kind");
    end else begin
      $display("PASS rd_queue");
    end
    $finish;
  end

endmodule
