// =============================================================================
// tb_cmd_queue.sv : unit testbench of queues, scheduler and timing
// =============================================================================

module tb_cmd_queue;
  import opd_pkg::*;
  import tb_cq_pkg::*;

  localparam int MaxReports = 20;
  localparam int NumTags    = NumPorts * RobDepth;
  localparam int UrgentNote = 112;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  opd_cfg_t                             cfg;

  logic                                 rq_ins_valid;
  opd_rq_ins_t                          rq_ins;
  logic                                 wq_ins_valid;
  opd_wq_ins_t                          wq_ins;
  logic          [QIdxW-1:0]            wq_ins_idx;
  logic          [QIdxW:0]              rq_free;
  logic          [QIdxW:0]              wq_free;

  opd_bundle_t                          pick;
  opd_pick_hot_t                        pick_hot;
  opd_bundle_t                          issue;
  opd_ready_t                           ready;
  opd_rows_t                            rows;
  opd_sched_cand_t                      sched_cand;
  opd_sched_ctl_t                       sched_ctl;

  opd_widx_t                            merge_done;
  logic                                 merge_pop;
  opd_widx_t                            wdb_read_done;
  logic          [MaxRanks-1:0]         rank_pending;
  logic                                 urgent_pending;

  logic                                 init_busy;
  opd_mcmd_t                            init_cmd;
  opd_mcmd_t     [NumMntSrc-1:0]        mnt_req;
  logic          [NumMntSrc-1:0]        mnt_gnt;
  logic          [NumMntSrc-1:0][MaxRanks-1:0] mnt_hold;
  logic                                 quiesce_req;
  logic                                 quiesce_ack;

  opd_cmd_queue u_cmd_queue (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .rq_ins_valid_i  (rq_ins_valid),
    .rq_ins_i        (rq_ins),
    .rd_lend_i       ('0),
    .wq_ins_valid_i  (wq_ins_valid),
    .wq_ins_i        (wq_ins),
    .wq_ins_idx_o    (wq_ins_idx),
    .rq_free_o       (rq_free),
    .wq_free_o       (wq_free),
    .rows_i          (rows),
    .ready_i         (ready),
    .pick_i          (pick),
    .ctl_i           (sched_ctl),
    .cand_o          (sched_cand),
    .merge_done_i    (merge_done),
    .wdb_read_done_i (wdb_read_done),
    .rank_pending_o  (rank_pending),
    .urgent_pending_o(urgent_pending)
  );

  opd_scheduler u_scheduler (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .cfg_i         (cfg),
    .cand_i        (sched_cand),
    .ctl_o         (sched_ctl),
    .ready_i       (ready),
    .rows_i        (rows),
    .init_busy_i   (init_busy),
    .init_cmd_i    (init_cmd),
    .mnt_req_i     (mnt_req),
    .mnt_hold_i    (mnt_hold),
    .act_fence_i   ('0),
    .mnt_gnt_o     (mnt_gnt),
    .quiesce_req_i (quiesce_req),
    .quiesce_ack_o (quiesce_ack),
    .upd_hold_i    (1'b0),
    .data_idle_o   (),
    .cmd_quiet_o   (),
    .merge_pop_i   (merge_pop),
    .pick_o        (pick),
    .pick_hot_o    (pick_hot),
    .issue_o       (issue)
  );

  opd_bank_timing u_bank_timing (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .cfg_i   (cfg),
    .pick_i  (pick),
    .pick_hot_i (pick_hot),
    .ready_o (ready),
    .rows_o  (rows)
  );

  always #1.25 clk = ~clk;

  // ===========================================================================
  // Scoreboard records
  // ===========================================================================

  typedef struct {
    opd_daddr_t daddr;
    bit         partial;
    opd_cls_e   cls;
    int         slot;
    int         prev;
    longint     ins;
    longint     rmw;
    longint     merge;
    longint     cas;
  } write_rec_t;

  typedef struct {
    opd_daddr_t daddr;
    opd_cls_e   cls;
    int         tag;
    int         expect_ver;
    longint     ins;
    longint     done;
    bit         forwarded;
  } read_rec_t;

  typedef struct {
    opd_daddr_t daddr;
    bit         partial;
    opd_cls_e   cls;
  } wr_stim_t;

  typedef struct {
    opd_daddr_t daddr;
    opd_cls_e   cls;
  } rd_stim_t;

  // Index 0 of both lists is a placeholder, so id 0 means none
  write_rec_t  writes[$];
  read_rec_t   reads[$];
  int          newest_write[tb_line_key_t];
  int          dram_ver[tb_line_key_t];
  int          slot_owner[WrqDepth];
  longint      slot_pin_until[WrqDepth];
  int          tag_read[NumTags];
  int          tag_free[$];

  // Data path events, one per cycle at most
  int          fetch_at[longint];
  int          merge_at[longint];

  // Bank shadow
  bit          bank_open[NumBanks];
  int          bank_row[NumBanks];
  longint      bank_act_t[NumBanks];
  longint      bank_pre_t[NumBanks];
  longint      rank_ref_t[MaxRanks];

  // Stimulus
  wr_stim_t    wr_stim[$];
  rd_stim_t    rd_stim[$];
  bit          pair_next;
  int          gap_on_pct;
  int          gap_mean;
  int          gap_left;
  int          run_left;

  // Maintenance source 0
  bit          hold_rank[MaxRanks];
  bit          held_next[MaxRanks];
  bit          held_issue[MaxRanks];
  opd_mcmd_t   mnt_cmd;
  opd_mcmd_t   mnt_granted;
  int          mnt_grants;
  longint      mnt_gnt_cycle;
  bit          allow_maint;

  // Run state
  string       plant;
  bit          trace;
  longint      trace_until;
  bit          planted;
  int          planted_bank = -1;
  opd_cas_t    last_write;
  longint      cycle;
  bit          running;
  int          errors;
  string       test_name;
  int          seed;
  int          fetch_delay;
  int          merge_delay;
  int          writes_open;
  int          reads_open;
  int          rmw_open;
  int          max_wait[string];
  int          count_of[string];
  int          cover_count[string];

  function automatic void fail(string text);
    errors++;
    if (errors <= MaxReports) $display("[cycle %0d] ERROR %s", cycle, text);
  endfunction

  function automatic void note_wait(string cls, longint wait_cycles);
    if (!max_wait.exists(cls) || wait_cycles > max_wait[cls]) max_wait[cls] = int'(wait_cycles);
    count_of[cls] = count_of.exists(cls) ? count_of[cls] + 1 : 1;
  endfunction

  function automatic void hit(string name);
    cover_count[name] = cover_count.exists(name) ? cover_count[name] + 1 : 1;
  endfunction

  function automatic tb_line_key_t key(opd_daddr_t a);
    return tb_line_key_t'(a);
  endfunction

  function automatic int bank_of(opd_daddr_t a);
    return int'(bank_index(a));
  endfunction

  function automatic int read_bound(opd_cls_e cls);
    return 4 * int'(cls == ClsUrgent ? cfg.age.urgent : cfg.age.read) + 1000;
  endfunction

  function automatic int write_bound();
    return 4 * int'(cfg.age.write) + 1000;
  endfunction

  // ===========================================================================
  // Issue monitor
  // ===========================================================================

  function automatic void check_open(opd_daddr_t a, string what, int cas_phase);
    int b = bank_of(a);
    if (!bank_open[b]) begin
      fail($sformatf("%s to closed bank %0d (%s)", what, b, addr_text(a)));
    end else if (bank_row[b] != int'(a.row)) begin
      fail($sformatf("%s to bank %0d at row %0h, open row %0h", what, b, a.row, bank_row[b]));
    end else if (4 * cycle + cas_phase - bank_act_t[b] < longint'(cfg.tim.rcd) - longint'(cfg.lat.al)) begin
      fail($sformatf("%s to bank %0d %0d nCK after its ACT (tRCD %0d)", what, b,
                     4 * cycle + cas_phase - bank_act_t[b], cfg.tim.rcd));
    end
  endfunction

  // The data path follows the real bundle, so a planted fault only reaches the checks
  function automatic void schedule_fetch();
    int word;
    if (issue.cas.valid && issue.cas.kind inside {CasWr, CasFwd}) begin
      word = int'((issue.cas.kind == CasFwd) ? issue.cas.source : issue.cas.tag.widx);
      fetch_at[cycle+fetch_delay] = word;
      if (slot_pin_until[word] < cycle + fetch_delay) begin
        slot_pin_until[word] = cycle + fetch_delay;
      end
    end
  endfunction

  function automatic void read_issue(opd_cas_t cas, bit forward);
    int        tag = int'(cas.tag.port) * RobDepth + int'(cas.tag.slot);
    int        id  = tag_read[tag];
    int        w;
    read_rec_t r;
    string     what = forward ? "CasFwd" : "CasRd";
    if (cas.tag.dst != DstPort) begin
      fail($sformatf("%s with destination %0d", what, cas.tag.dst));
      return;
    end
    if (id == 0) begin
      fail($sformatf("%s for port %0d slot %0d with no read outstanding (duplicate or lost tag)",
                     what, cas.tag.port, cas.tag.slot));
      return;
    end
    r = reads[id];
    if (r.daddr != cas.daddr) begin
      fail($sformatf("%s read %0d address %s, inserted %s", what, id, addr_text(cas.daddr),
                     addr_text(r.daddr)));
    end

    if (forward) begin
      w = slot_owner[cas.tag.widx];
      if (r.expect_ver == 0) begin
        fail($sformatf("read %0d forwarded from slot %0d with no older write to its line", id,
                       cas.tag.widx));
      end else if (w != r.expect_ver) begin
        fail($sformatf("read %0d forwarded slot %0d owned by write %0d, newest older write is %0d (slot %0d)",
                       id, cas.tag.widx, w, r.expect_ver, writes[r.expect_ver].slot));
      end else if (writes[w].partial && (writes[w].merge < 0 || writes[w].merge >= cycle)) begin
        fail($sformatf("read %0d forwarded partial write %0d prior its merge", id, w));
      end
      schedule_fetch();
      hit("forward");
      if (writes[w].partial) hit("forward_of_merged_partial");
    end else begin
      check_open(cas.daddr, what, int'(cfg.phy.rd_phase));
      if (dram_ver[key(r.daddr)] != r.expect_ver) begin
        fail($sformatf("read %0d of %s reads version %0d from DRAM, newest write prior it is %0d",
                       id, addr_text(r.daddr), dram_ver[key(r.daddr)], r.expect_ver));
      end
      if (r.expect_ver != 0) hit("dram_read_after_retired_write");
    end

    reads[id].done      = cycle;
    reads[id].forwarded = forward;
    tag_read[tag]       = 0;
    tag_free.push_back(tag);
    reads_open--;
    if (r.cls == ClsUrgent && cycle - r.ins > UrgentNote) begin
      $display("[cycle %0d] NOTE urgent read %0d of %s picked after %0d cycles (%s)", cycle, id,
               addr_text(r.daddr), cycle - r.ins, forward ? "forward" : "DRAM read");
      if (r.expect_ver != 0) begin
        $display("  newest older write %0d: inserted %0d partial %0b prev %0d rmw %0d merge %0d cas %0d",
                 r.expect_ver, writes[r.expect_ver].ins, writes[r.expect_ver].partial,
                 writes[r.expect_ver].prev, writes[r.expect_ver].rmw, writes[r.expect_ver].merge,
                 writes[r.expect_ver].cas);
      end
    end
    note_wait(forward ? (r.cls == ClsUrgent ? "urgent forward" : "forward") :
              (r.cls == ClsUrgent ? "urgent read" : "read"), cycle - r.ins);
  endfunction

  function automatic void rmw_issue(opd_cas_t cas);
    int w = slot_owner[cas.tag.widx];
    int prior;
    if (w == 0 || !writes[w].partial || writes[w].cas >= 0) begin
      fail($sformatf("RMW read for slot %0d, which holds no unissued partial write", cas.tag.widx));
      return;
    end
    if (writes[w].rmw >= 0) begin
      fail($sformatf("second RMW read for write %0d", w));
      return;
    end
    if (writes[w].daddr != cas.daddr) begin
      fail($sformatf("RMW read of write %0d at %s, inserted %s", w, addr_text(cas.daddr),
                     addr_text(writes[w].daddr)));
    end
    check_open(cas.daddr, "RMW read", int'(cfg.phy.rd_phase));
    prior = dram_ver[key(writes[w].daddr)];
    if (prior != writes[w].prev) begin
      fail($sformatf("RMW read of write %0d reads version %0d, older write is %0d", w, prior,
                     writes[w].prev));
    end
    writes[w].rmw = cycle;
    if (issue.cas.valid && issue.cas.kind == CasRd && issue.cas.tag.dst == DstMerge) begin
      merge_at[cycle+merge_delay] = int'(issue.cas.tag.widx);
      if (slot_pin_until[issue.cas.tag.widx] < cycle + merge_delay) begin
        slot_pin_until[issue.cas.tag.widx] = cycle + merge_delay;
      end
      rmw_open++;
    end
    note_wait("rmw read", cycle - writes[w].ins);
  endfunction

  // Old line of a partial write taken from the WDB word of the write before it
  function automatic void wdb_merge_issue(opd_cas_t cas);
    int w = slot_owner[cas.tag.widx];
    int p;
    if (w == 0 || !writes[w].partial || writes[w].cas >= 0 || writes[w].rmw >= 0) begin
      fail($sformatf("WDB merge into slot %0d, which holds no partial write waiting for its old line",
                     cas.tag.widx));
      return;
    end
    p = writes[w].prev;
    if (p == 0 || slot_owner[cas.source] != p) begin
      fail($sformatf("WDB merge of write %0d reads slot %0d owned by write %0d, older write is %0d",
                     w, cas.source, slot_owner[cas.source], p));
      return;
    end
    if (writes[p].partial && (writes[p].merge < 0 || writes[p].merge >= cycle)) begin
      fail($sformatf("WDB merge of write %0d reads partial write %0d prior its merge", w, p));
    end
    writes[w].rmw = cycle;
    merge_at[cycle+merge_delay] = int'(cas.tag.widx);
    if (slot_pin_until[cas.tag.widx] < cycle + merge_delay) begin
      slot_pin_until[cas.tag.widx] = cycle + merge_delay;
    end
    rmw_open++;
    schedule_fetch();
    hit("wdb_merge");
    note_wait("wdb merge", cycle - writes[w].ins);
  endfunction

  function automatic void write_issue(opd_cas_t cas);
    int w = slot_owner[cas.tag.widx];
    int p;
    if (w == 0 || writes[w].cas >= 0) begin
      fail($sformatf("CasWr for slot %0d, which holds no unissued write (duplicate)", cas.tag.widx));
      return;
    end
    if (writes[w].daddr != cas.daddr) begin
      fail($sformatf("CasWr of write %0d at %s, inserted %s", w, addr_text(cas.daddr),
                     addr_text(writes[w].daddr)));
    end
    check_open(cas.daddr, "CasWr", int'(cfg.phy.wr_phase));
    if (writes[w].partial && (writes[w].merge < 0 || writes[w].merge >= cycle)) begin
      fail($sformatf("CasWr of partial write %0d prior its merge", w));
    end
    p = writes[w].prev;
    if (p != 0 && writes[p].cas < 0) begin
      fail($sformatf("CasWr of write %0d ahead of older write %0d to %s", w, p,
                     addr_text(writes[w].daddr)));
    end
    writes[w].cas = cycle;
    dram_ver[key(writes[w].daddr)] = w;
    schedule_fetch();
    writes_open--;
    note_wait(writes[w].cls == ClsUrgent ? "urgent write" : "write", cycle - writes[w].ins);
  endfunction

  // Planted faults in the observed bundle, so every check is shown to fire
  function automatic void plant_fault(ref opd_bundle_t bundle);
    if (planted || cycle < 200) return;
    case (plant)
      "drop_read": begin
        if (bundle.cas.valid && bundle.cas.kind == CasRd && bundle.cas.tag.dst == DstPort) begin
          bundle.cas.valid = 1'b0;
          planted = 1'b1;
        end
      end
      "dup_write": begin
        if (!bundle.cas.valid && last_write.valid) begin
          bundle.cas = last_write;
          planted = 1'b1;
        end
      end
      "bad_widx": begin
        if (bundle.cas.valid && bundle.cas.kind == CasFwd) begin
          bundle.cas.tag.widx = bundle.cas.tag.widx ^ 1'b1;
          planted = 1'b1;
        end
      end
      "bad_row": begin
        if (bundle.act.valid) begin
          bundle.act.daddr.row = bundle.act.daddr.row ^ 1'b1;
          planted      = 1'b1;
          planted_bank = bank_of(bundle.act.daddr);
        end
      end
      default: ;
    endcase
    if (bundle.cas.valid && bundle.cas.kind == CasWr) last_write = bundle.cas;
  endfunction

  function automatic void monitor_issue();
    opd_bundle_t bundle = issue;
    int          cas_bank = -1;
    int          act_bank = -1;
    int          pre_bank = -1;
    plant_fault(bundle);
    if (trace && cycle < trace_until) begin
      $display("[cycle %0d] cas %0b kind %0d ap %0b %s dst %0d widx %0d | act %0b %s | mc %0d r%0d bg%0d ba%0d | mode %0b op %0d wr_any %0b rd_any %0b pending %0d ready wr %h act %h pre %h open %h",
               cycle, bundle.cas.valid, bundle.cas.kind, bundle.cas.ap, addr_text(bundle.cas.daddr),
               bundle.cas.tag.dst, bundle.cas.tag.widx, bundle.act.valid, addr_text(bundle.act.daddr),
               bundle.mc.cmd, bundle.mc.rank, bundle.mc.bg, bundle.mc.ba, sched_ctl.write_mode,
               sched_ctl.op, sched_cand.wr_any, sched_cand.rd_any, sched_cand.wr_pending, ready.wr,
               ready.act, ready.pre, rows.open);
    end

    // CAS
    if (bundle.cas.valid) begin
      if (bundle.cas.kind != CasFwd) begin
        cas_bank = bank_of(bundle.cas.daddr);
        if (held_issue[bundle.cas.daddr.rank]) begin
          fail($sformatf("CAS to held rank %0d", bundle.cas.daddr.rank));
        end
      end
      case (bundle.cas.kind)
        CasRd: begin
          if (bundle.cas.tag.dst == DstMerge) rmw_issue(bundle.cas);
          else read_issue(bundle.cas, 1'b0);
        end
        CasFwd: begin
          if (bundle.cas.tag.dst == DstMerge) wdb_merge_issue(bundle.cas);
          else read_issue(bundle.cas, 1'b1);
        end
        CasWr:   write_issue(bundle.cas);
        default: fail("CAS of unknown kind");
      endcase
      if (bundle.cas.kind != CasFwd && bundle.cas.ap) begin
        bank_open[cas_bank] = 1'b0;
        hit("auto_precharge");
      end
      if (cas_bank >= 0 && cas_bank == planted_bank) planted_bank = -1;
    end

    // PRE and maintenance
    case (bundle.mc.cmd)
      McNone: ;
      McPre: begin
        pre_bank = int'({bundle.mc.rank, bundle.mc.bg, bundle.mc.ba});
        bank_open[pre_bank]  = 1'b0;
        bank_pre_t[pre_bank] = 4 * cycle + cfg.phy.pre_phase;
        // A planted row closed before any CAS reached it is planted again
        if (pre_bank == planted_bank) begin
          planted      = 1'b0;
          planted_bank = -1;
        end
      end
      McPrea: begin
        if (!allow_maint) fail("PREA without a maintenance request");
        for (int b = 0; b < BanksPerRank; b++) begin
          bank_open[int'(bundle.mc.rank)*BanksPerRank+b]  = 1'b0;
          bank_pre_t[int'(bundle.mc.rank)*BanksPerRank+b] = 4 * cycle + cfg.phy.pre_phase;
        end
        if (planted_bank >= 0 && planted_bank / BanksPerRank == int'(bundle.mc.rank)) begin
          planted      = 1'b0;
          planted_bank = -1;
        end
        hit("prea");
      end
      McRef: begin
        if (!allow_maint) fail("REF without a maintenance request");
        for (int b = 0; b < BanksPerRank; b++) begin
          if (bank_open[int'(bundle.mc.rank)*BanksPerRank+b]) begin
            fail($sformatf("REF to rank %0d with bank %0d open", bundle.mc.rank, b));
          end
        end
        rank_ref_t[bundle.mc.rank] = 4 * cycle + cfg.phy.pre_phase;
        hit("refresh");
      end
      default: fail($sformatf("unexpected maintenance command %0d", bundle.mc.cmd));
    endcase

    // ACT
    if (bundle.act.valid) begin
      act_bank = bank_of(bundle.act.daddr);
      if (bank_open[act_bank]) begin
        fail($sformatf("ACT to open bank %0d", act_bank));
      end
      if (4 * cycle + cfg.phy.act_phase - bank_pre_t[act_bank] < longint'(cfg.tim.rp)) begin
        fail($sformatf("ACT to bank %0d %0d nCK after its PRE (tRP %0d)", act_bank,
                       4 * cycle + cfg.phy.act_phase - bank_pre_t[act_bank], cfg.tim.rp));
      end
      if (4 * cycle + cfg.phy.act_phase - rank_ref_t[bundle.act.daddr.rank] < longint'(cfg.tim.rfc1)) begin
        fail($sformatf("ACT to rank %0d inside tRFC", bundle.act.daddr.rank));
      end
      if (held_issue[bundle.act.daddr.rank]) begin
        fail($sformatf("ACT to held rank %0d", bundle.act.daddr.rank));
      end
      bank_open[act_bank]  = 1'b1;
      bank_row[act_bank]   = int'(bundle.act.daddr.row);
      bank_act_t[act_bank] = 4 * cycle + cfg.phy.act_phase;
    end

    if (cas_bank >= 0 && (cas_bank == act_bank || cas_bank == pre_bank)) begin
      fail($sformatf("CAS, ACT or PRE to bank %0d in one bundle", cas_bank));
    end
    if (act_bank >= 0 && act_bank == pre_bank) begin
      fail($sformatf("ACT and PRE to bank %0d in one bundle", act_bank));
    end
  endfunction

  // Open rows of the timing unit after the same commands
  function automatic void cross_check_rows();
    for (int b = 0; b < NumBanks; b++) begin
      if (rows.open[b] != bank_open[b] || (bank_open[b] && int'(rows.row[b]) != bank_row[b])) begin
        fail($sformatf("rows_o bank %0d open %0b row %0h, shadow open %0b row %0h", b, rows.open[b],
                       rows.row[b], bank_open[b], bank_row[b]));
      end
    end
  endfunction

  function automatic void check_bounds();
    for (int id = 1; id < reads.size(); id++) begin
      if (reads[id].done < 0 && cycle - reads[id].ins > read_bound(reads[id].cls) &&
          cycle - reads[id].ins <= read_bound(reads[id].cls) + 16) begin
        fail($sformatf("read %0d (%s, class %0d) not picked %0d cycles after insertion", id,
                       addr_text(reads[id].daddr), reads[id].cls, read_bound(reads[id].cls)));
      end
    end
    for (int id = 1; id < writes.size(); id++) begin
      if (writes[id].cas < 0 && cycle - writes[id].ins > write_bound() &&
          cycle - writes[id].ins <= write_bound() + 16) begin
        fail($sformatf("write %0d (%s, partial %0b) not picked %0d cycles after insertion", id,
                       addr_text(writes[id].daddr), writes[id].partial, write_bound()));
      end
    end
  endfunction

  // ===========================================================================
  // Hit and miss summaries
  // ===========================================================================

  // Highest class of the CAS-eligible hits and of the misses offered to the
  // miss picks of each bank, rebuilt from the queue entries at every clock
  // edge. RMW reads count in the read direction.
  logic      [NumBanks-1:0] exp_hit_rd;
  logic      [NumBanks-1:0] exp_hit_wr;
  opd_prio_e [NumBanks-1:0] exp_rd_prio;
  opd_prio_e [NumBanks-1:0] exp_wr_prio;
  logic      [NumBanks-1:0] exp_miss_rd;
  logic      [NumBanks-1:0] exp_miss_wr;
  opd_prio_e [NumBanks-1:0] exp_miss_rd_prio;
  opd_prio_e [NumBanks-1:0] exp_miss_wr_prio;
  logic      [NumBanks-1:0] pipe_miss_rd;
  logic      [NumBanks-1:0] pipe_miss_wr;
  opd_prio_e [NumBanks-1:0] pipe_miss_rd_prio;
  opd_prio_e [NumBanks-1:0] pipe_miss_wr_prio;

  function automatic opd_prio_e higher(opd_prio_e a, opd_prio_e b);
    return (a > b) ? a : b;
  endfunction

  always_ff @(posedge clk) begin
    logic      [NumBanks-1:0] hit_rd;
    logic      [NumBanks-1:0] hit_wr;
    opd_prio_e [NumBanks-1:0] rd_prio;
    opd_prio_e [NumBanks-1:0] wr_prio;
    logic      [NumBanks-1:0] miss_rd;
    logic      [NumBanks-1:0] miss_wr;
    opd_prio_e [NumBanks-1:0] miss_rd_prio;
    opd_prio_e [NumBanks-1:0] miss_wr_prio;
    hit_rd       = '0;
    hit_wr       = '0;
    rd_prio      = {NumBanks{PrioNormal}};
    wr_prio      = {NumBanks{PrioNormal}};
    miss_rd      = '0;
    miss_wr      = '0;
    miss_rd_prio = {NumBanks{PrioNormal}};
    miss_wr_prio = {NumBanks{PrioNormal}};
    for (int i = 0; i < RdqDepth; i++) begin
      opd_prio_e prio;
      int        b;
      prio = opd_prio_e'({u_cmd_queue.u_rd_queue.aged_q[i], u_cmd_queue.u_rd_queue.urgent[i]});
      b    = bank_of(u_cmd_queue.u_rd_queue.daddr_q[i]);
      if (u_cmd_queue.u_rd_queue.cas_elig[i]) begin
        hit_rd[b]  = 1'b1;
        rd_prio[b] = higher(rd_prio[b], prio);
      end
      if (u_cmd_queue.u_rd_queue.miss_elig[i] && u_cmd_queue.u_rd_queue.built[i]) begin
        miss_rd[b]      = 1'b1;
        miss_rd_prio[b] = higher(miss_rd_prio[b], prio);
      end
    end
    for (int j = 0; j < WrqDepth; j++) begin
      opd_prio_e prio;
      int        b;
      prio = opd_prio_e'({u_cmd_queue.u_wr_queue.aged_q[j], u_cmd_queue.u_wr_queue.urgent[j]});
      b    = bank_of(u_cmd_queue.u_wr_queue.daddr_q[j]);
      if (u_cmd_queue.u_wr_queue.rmw_cas_elig[j]) begin
        hit_rd[b]  = 1'b1;
        rd_prio[b] = higher(rd_prio[b], prio);
      end
      if (u_cmd_queue.u_wr_queue.wr_cas_elig[j]) begin
        hit_wr[b]  = 1'b1;
        wr_prio[b] = higher(wr_prio[b], prio);
      end
      if (u_cmd_queue.u_wr_queue.miss_elig[j] && u_cmd_queue.u_wr_queue.built[j]) begin
        if (u_cmd_queue.u_wr_queue.rmw_wait[j]) begin
          miss_rd[b]      = 1'b1;
          miss_rd_prio[b] = higher(miss_rd_prio[b], prio);
        end else begin
          miss_wr[b]      = 1'b1;
          miss_wr_prio[b] = higher(miss_wr_prio[b], prio);
        end
      end
    end
    exp_hit_rd       <= hit_rd;
    exp_hit_wr       <= hit_wr;
    exp_rd_prio      <= rd_prio;
    exp_wr_prio      <= wr_prio;
    // The command queue registers the miss summaries once more
    pipe_miss_rd      <= miss_rd;
    pipe_miss_wr      <= miss_wr;
    pipe_miss_rd_prio <= miss_rd_prio;
    pipe_miss_wr_prio <= miss_wr_prio;
    exp_miss_rd       <= pipe_miss_rd;
    exp_miss_wr       <= pipe_miss_wr;
    exp_miss_rd_prio  <= pipe_miss_rd_prio;
    exp_miss_wr_prio  <= pipe_miss_wr_prio;
  end

  function automatic void check_hit_summary();
    opd_prio_e [NumBanks-1:0] rd_prio = sched_cand.hit_rd_prio;
    opd_prio_e [NumBanks-1:0] wr_prio = sched_cand.hit_wr_prio;
    // A planted fault raises the class of the first bank seen with a normal read hit
    if (plant == "hit_prio" && !planted) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (exp_hit_rd[b] && exp_rd_prio[b] == PrioNormal) begin
          rd_prio[b] = PrioUrgent;
          planted    = 1'b1;
          break;
        end
      end
    end
    if (sched_cand.hit_rd != exp_hit_rd || sched_cand.hit_wr != exp_hit_wr) begin
      fail($sformatf("hit_rd %h hit_wr %h, entries give %h and %h", sched_cand.hit_rd,
                     sched_cand.hit_wr, exp_hit_rd, exp_hit_wr));
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (rd_prio[b] != exp_rd_prio[b] || wr_prio[b] != exp_wr_prio[b]) begin
        fail($sformatf("bank %0d hit classes read %0d write %0d, entries give %0d and %0d", b,
                       rd_prio[b], wr_prio[b], exp_rd_prio[b], exp_wr_prio[b]));
      end
      if (exp_hit_rd[b] && exp_rd_prio[b] != PrioNormal) hit("hit_rd_prio_raised");
      if (exp_hit_wr[b] && exp_wr_prio[b] != PrioNormal) hit("hit_wr_prio_raised");
      if (exp_hit_rd[b] && exp_rd_prio[b] == PrioAgedUrgent) hit("hit_rd_prio_aged_urgent");
    end
  endfunction

  function automatic void check_miss_summary();
    logic [NumBanks-1:0] miss_wr = sched_cand.miss_wr_bank;
    opd_prio_e [NumBanks-1:0] rd_prio = sched_cand.miss_rd_prio;
    opd_prio_e [NumBanks-1:0] wr_prio = sched_cand.miss_wr_prio;
    // A planted fault hides the first bank seen with a write miss
    if (plant == "miss_bank" && !planted) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (exp_miss_wr[b]) begin
          miss_wr[b] = 1'b0;
          planted    = 1'b1;
          break;
        end
      end
    end
    if (sched_cand.miss_rd_bank != exp_miss_rd || miss_wr != exp_miss_wr) begin
      fail($sformatf("miss_rd_bank %h miss_wr_bank %h, entries give %h and %h",
                     sched_cand.miss_rd_bank, miss_wr, exp_miss_rd, exp_miss_wr));
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (rd_prio[b] != exp_miss_rd_prio[b] || wr_prio[b] != exp_miss_wr_prio[b]) begin
        fail($sformatf("bank %0d miss classes read %0d write %0d, entries give %0d and %0d", b,
                       rd_prio[b], wr_prio[b], exp_miss_rd_prio[b], exp_miss_wr_prio[b]));
      end
      if (exp_miss_rd[b] && exp_miss_rd_prio[b] != PrioNormal) hit("miss_rd_prio_raised");
      if (exp_miss_wr[b] && exp_miss_wr_prio[b] != PrioNormal) hit("miss_wr_prio_raised");
      if (exp_miss_rd[b] && exp_miss_wr[b]) hit("miss_both_directions");
    end
  endfunction

  // ===========================================================================
  // Data path model
  // ===========================================================================

  function automatic void drive_data_path();
    merge_done    = '0;
    merge_pop     = 1'b0;
    wdb_read_done = '0;
    if (fetch_at.exists(cycle)) begin
      wdb_read_done.valid = 1'b1;
      wdb_read_done.idx   = QIdxW'(fetch_at[cycle]);
      fetch_at.delete(cycle);
    end
    if (merge_at.exists(cycle)) begin
      int w = slot_owner[merge_at[cycle]];
      merge_done.valid = 1'b1;
      merge_done.idx   = QIdxW'(merge_at[cycle]);
      merge_pop        = 1'b1;
      writes[w].merge  = cycle;
      rmw_open--;
      merge_at.delete(cycle);
    end
  endfunction

  // ===========================================================================
  // Insertion
  // ===========================================================================

  function automatic bit gap_now();
    if (gap_on_pct >= 100) return 1'b0;
    if (run_left > 0) begin
      run_left--;
      return 1'b0;
    end
    if (gap_left > 0) begin
      gap_left--;
      return 1'b1;
    end
    if ($urandom_range(99, 0) < gap_on_pct) begin
      run_left = $urandom_range(2 * gap_mean, 1);
      return 1'b0;
    end
    gap_left = $urandom_range(gap_mean, 1);
    return 1'b1;
  endfunction

  function automatic void insert_write(wr_stim_t s);
    write_rec_t   rec;
    int           slot = int'(wq_ins_idx);
    int           old  = slot_owner[slot];
    tb_line_key_t k    = key(s.daddr);
    if (old != 0 && (writes[old].cas < 0 || (writes[old].rmw >= 0 && writes[old].merge < 0))) begin
      fail($sformatf("wq_ins_idx %0d given to a new write while write %0d still uses it", slot, old));
    end
    if (slot_pin_until[slot] >= cycle) begin
      fail($sformatf("wq_ins_idx %0d given to a new write prior its WDB word was read", slot));
    end
    if (old != 0) hit("slot_reused");
    rec.daddr   = s.daddr;
    rec.partial = s.partial;
    rec.cls     = s.cls;
    rec.slot    = slot;
    rec.prev    = newest_write.exists(k) ? newest_write[k] : 0;
    rec.ins     = cycle;
    rec.rmw     = -1;
    rec.merge   = -1;
    rec.cas     = -1;
    writes.push_back(rec);
    newest_write[k]  = writes.size() - 1;
    slot_owner[slot] = writes.size() - 1;
    if (!dram_ver.exists(k)) dram_ver[k] = 0;
    if (rec.prev != 0 && writes[rec.prev].cas < 0) hit("write_chain");

    wq_ins_valid     = 1'b1;
    wq_ins.daddr     = s.daddr;
    wq_ins.cls       = s.cls;
    wq_ins.partial   = s.partial;
    wq_ins.port      = PortW'($urandom_range(NumPorts - 1, 0));
    writes_open++;
  endfunction

  function automatic void insert_read(rd_stim_t s);
    read_rec_t    rec;
    tb_line_key_t k   = key(s.daddr);
    int           tag = tag_free.pop_front();
    rec.daddr      = s.daddr;
    rec.cls        = s.cls;
    rec.tag        = tag;
    rec.expect_ver = newest_write.exists(k) ? newest_write[k] : 0;
    rec.ins        = cycle;
    rec.done       = -1;
    rec.forwarded  = 1'b0;
    reads.push_back(rec);
    tag_read[tag] = reads.size() - 1;
    if (!dram_ver.exists(k)) dram_ver[k] = 0;

    rq_ins_valid = 1'b1;
    rq_ins.daddr = s.daddr;
    rq_ins.cls   = s.cls;
    rq_ins.port  = PortW'(tag / RobDepth);
    rq_ins.slot  = RobIdxW'(tag % RobDepth);
    rq_ins.tid   = '0;
    rq_ins.age   = '0;
    reads_open++;
  endfunction

  // A write goes first when both are offered, because the queues order it first
  function automatic void drive_insertion();
    bit stall = merge_at.exists(cycle) || merge_at.exists(cycle + 1);
    bit gap   = gap_now();
    bit rd_ok;
    bit wr_ok;
    rq_ins_valid = 1'b0;
    wq_ins_valid = 1'b0;
    rq_ins       = '0;
    wq_ins       = '0;
    if (gap) return;

    wr_ok = wr_stim.size() > 0 && int'(wq_free) > 0 && !stall;
    rd_ok = rd_stim.size() > 0 && tag_free.size() > 0 &&
            (rd_stim[0].cls == ClsUrgent ? int'(rq_free) > 0 : int'(rq_free) > UrgentRsv);
    if (pair_next) begin
      if (!(wr_ok && rd_ok)) return;
      pair_next = 1'b0;
    end
    if (wr_ok) insert_write(wr_stim.pop_front());
    if (rd_ok) insert_read(rd_stim.pop_front());
  endfunction

  // ===========================================================================
  // Maintenance source
  // ===========================================================================

  function automatic void drive_maint();
    mnt_req    = '{default: '0};
    mnt_req[0] = mnt_cmd;
    mnt_req[1].cmd = McNone;
    mnt_hold   = '0;
    for (int r = 0; r < MaxRanks; r++) mnt_hold[0][r] = hold_rank[r];
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  // Outputs are sampled and inputs driven at the falling edge. Combinational
  // outputs that depend on this cycle's inputs are sampled a quarter later.
  task automatic cycle_loop();
    forever begin
      @(negedge clk);
      cycle++;

      // The scheduler registers the hold, and its next pick reaches issue a
      // cycle later. The bundle seen now was picked under the hold driven two
      // cycles back.
      held_issue = held_next;
      for (int r = 0; r < MaxRanks; r++) held_next[r] = mnt_hold[0][r];

      if (running) begin
        if (mnt_gnt_cycle == cycle - 1) begin
          if (issue.mc.cmd != mnt_granted.cmd || issue.mc.rank != mnt_granted.rank) begin
            fail($sformatf("granted maintenance command %0d not in the next issue (issue has %0d)",
                           mnt_granted.cmd, issue.mc.cmd));
          end
        end
        monitor_issue();
        check_hit_summary();
        check_miss_summary();
        if (plant != "bad_row") cross_check_rows();
        if (cycle % 16 == 0) check_bounds();
        if (int'(rq_free) > RdqDepth || int'(wq_free) > WrqDepth) fail("free count above depth");
        if (int'(rq_free) > RdqDepth - reads_open) begin
          fail($sformatf("rq_free %0d with %0d reads unpicked", rq_free, reads_open));
        end
        if (int'(wq_free) > WrqDepth - writes_open) begin
          fail($sformatf("wq_free %0d with %0d writes unissued", wq_free, writes_open));
        end
      end
      drive_data_path();
      drive_maint();
      if (running && mnt_req[0].cmd != McNone && !held_next[mnt_req[0].rank]) begin
        fail($sformatf("maintenance request to rank %0d without a hold in the cycle before", mnt_req[0].rank));
      end
      if (running) drive_insertion();
      #0.6;
      if (running && mnt_gnt[1]) fail("grant to idle maintenance source 1");
      if (running && mnt_gnt[0]) begin
        if (mnt_cmd.cmd == McNone) fail("grant to idle maintenance source 0");
        mnt_grants++;
        mnt_gnt_cycle = cycle;
        mnt_granted   = mnt_cmd;
        mnt_cmd       = '0;
      end
      if (running && wq_ins_valid && int'(wq_ins_idx) != writes[$].slot) begin
        fail($sformatf("wq_ins_idx moved from %0d to %0d within the insertion cycle",
                       writes[$].slot, wq_ins_idx));
      end
    end
  endtask

  // ===========================================================================
  // Test helpers
  // ===========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic put_write(opd_daddr_t a, bit partial, opd_cls_e cls, output int id);
    int prior = writes.size();
    wr_stim.push_back('{daddr: a, partial: partial, cls: cls});
    while (writes.size() == prior) @(negedge clk);
    id = prior;
    #0.1;
  endtask

  task automatic put_read(opd_daddr_t a, opd_cls_e cls, output int id);
    int prior = reads.size();
    rd_stim.push_back('{daddr: a, cls: cls});
    while (reads.size() == prior) @(negedge clk);
    id = prior;
    #0.1;
  endtask

  // Read and write in one cycle
  task automatic put_pair(opd_daddr_t ra, opd_cls_e rcls, opd_daddr_t wa, bit partial,
                          output int rid, output int wid);
    int rprior = reads.size();
    int wprior = writes.size();
    pair_next = 1'b1;
    wr_stim.push_back('{daddr: wa, partial: partial, cls: ClsNormal});
    rd_stim.push_back('{daddr: ra, cls: rcls});
    while (reads.size() == rprior) @(negedge clk);
    rid = rprior;
    wid = wprior;
    #0.1;
  endtask

  task automatic wait_write_cas(int id, int limit = 20000);
    int n = 0;
    while (writes[id].cas < 0 && n < limit) begin
      @(negedge clk);
      n++;
    end
    #0.1;
    if (writes[id].cas < 0) fail($sformatf("write %0d never issued its CAS", id));
  endtask

  task automatic wait_read(int id, int limit = 20000);
    int n = 0;
    while (reads[id].done < 0 && n < limit) begin
      @(negedge clk);
      n++;
    end
    #0.1;
    if (reads[id].done < 0) fail($sformatf("read %0d never picked", id));
  endtask

  // Everything picked, then a quiet period in which nothing may issue
  task automatic drain(int limit);
    int n = 0;
    while ((wr_stim.size() > 0 || rd_stim.size() > 0 || reads_open > 0 || writes_open > 0 ||
            rmw_open > 0) && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (n >= limit) begin
      fail($sformatf("drain timed out with %0d reads, %0d writes and %0d merges open, %0d and %0d not inserted",
                     reads_open, writes_open, rmw_open, rd_stim.size(), wr_stim.size()));
      for (int id = 1; id < reads.size() && id < 400; id++) begin
        if (reads[id].done < 0) begin
          $display("  open read %0d %s class %0d inserted %0d, newest older write %0d", id,
                   addr_text(reads[id].daddr), reads[id].cls, reads[id].ins, reads[id].expect_ver);
        end
      end
      for (int id = 1; id < writes.size(); id++) begin
        if (writes[id].cas < 0) begin
          $display("  open write %0d %s partial %0b slot %0d inserted %0d prev %0d rmw %0d merge %0d",
                   id, addr_text(writes[id].daddr), writes[id].partial, writes[id].slot,
                   writes[id].ins, writes[id].prev, writes[id].rmw, writes[id].merge);
        end
      end

      // A hung queue makes every later step of the test time out as well
      finish_test();
    end
    wait_cycles(400);
    if (int'(rq_free) != RdqDepth) fail($sformatf("rq_free %0d after drain", rq_free));
    if (int'(wq_free) != WrqDepth) fail($sformatf("wq_free %0d after drain", wq_free));
  endtask

  function automatic opd_daddr_t line(int rank, int bg, int ba, int row, int col);
    opd_daddr_t a;
    a.rank = RankW'(rank);
    a.bg   = BgW'(bg);
    a.ba   = BaW'(ba);
    a.row  = RowW'(row);
    a.col  = ColLineW'(col);
    return a;
  endfunction

  function automatic void finish_test();
    running = 1'b0;
    foreach (max_wait[cls]) begin
      $display("MEASURE max wait %-16s %6d cycles over %0d", cls, max_wait[cls], count_of[cls]);
    end
    foreach (cover_count[name]) $display("COVER %-28s %0d", name, cover_count[name]);
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  endfunction

  `include "tb_cq_tests.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string cfg_name;
    int    override;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rand";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CFG=%s", cfg_name)) cfg_name = "3200";
    if (!$value$plusargs("PLANT=%s", plant)) plant = "";
    trace = $test$plusargs("TRACE");
    if (!$value$plusargs("TRACE_UNTIL=%d", trace_until)) trace_until = 2000;
    void'($urandom(seed));

    cfg = (cfg_name == "rand") ? random_cfg() : reset_cfg();
    if ($value$plusargs("RAS=%d", override)) begin
      cfg.tim.ras = TimW'(override);
      cfg.tim.rc  = TimW'(override + cfg.tim.rp);
    end
    if ($value$plusargs("RCD=%d", override)) cfg.tim.rcd = TimW'(override);
    if ($value$plusargs("PAGE=%d", override)) begin
      cfg.page.policy[0] = opd_page_e'(override);
      cfg.page.policy[1] = opd_page_e'(override);
    end
    fetch_delay = 2;
    merge_delay = read_return(cfg) + int'(cfg.feat.alert_window) + 3;
    void'($value$plusargs("MERGE_DELAY=%d", merge_delay));

    begin
      write_rec_t none_write;
      read_rec_t  none_read;
      none_write = '{daddr: '0, partial: 1'b0, cls: ClsNormal, slot: -1, prev: 0, ins: 0, rmw: -1,
                     merge: -1, cas: 0};
      none_read  = '{daddr: '0, cls: ClsNormal, tag: -1, expect_ver: 0, ins: 0, done: 0,
                     forwarded: 1'b0};
      writes.push_back(none_write);
      reads.push_back(none_read);
    end
    for (int t = 0; t < NumTags; t++) tag_free.push_back(t);
    tag_free.shuffle();
    for (int b = 0; b < NumBanks; b++) begin
      bank_act_t[b] = -1000;
      bank_pre_t[b] = -1000;
    end
    for (int r = 0; r < MaxRanks; r++) rank_ref_t[r] = -100000;
    gap_on_pct = 100;
    gap_mean   = 8;

    rq_ins_valid  = 1'b0;
    rq_ins        = '0;
    wq_ins_valid  = 1'b0;
    wq_ins        = '0;
    merge_done    = '0;
    merge_pop     = 1'b0;
    wdb_read_done = '0;
    init_busy     = 1'b1;
    init_cmd      = '0;
    mnt_cmd       = '0;
    mnt_gnt_cycle = -10;
    quiesce_req   = 1'b0;
    drive_maint();

    $display("TEST %s seed %0d cfg %s: ras %0d rcd %0d rp %0d ccd_l %0d cl %0d cwl %0d pages %s/%s wm %0d/%0d age %0d/%0d/%0d two_ranks %0b merge delay %0d",
             test_name, seed, cfg_name, cfg.tim.ras, cfg.tim.rcd, cfg.tim.rp, cfg.tim.ccd_l, cfg.lat.cl,
             cfg.lat.cwl, page_name(cfg.page.policy[0]), page_name(cfg.page.policy[1]),
             cfg.sched.wr_hi_wm, cfg.sched.wr_lo_wm, cfg.age.urgent, cfg.age.read,
             cfg.age.write, cfg.map.two_ranks, merge_delay);
    if (trace) $display("cfg tim %p lat %p phy %p sched %p", cfg.tim, cfg.lat, cfg.phy, cfg.sched);

    // Reset, then a few cycles of initialization
    #0.3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;
    fork
      cycle_loop();
    join_none
    wait_cycles(5);
    init_busy = 1'b0;
    wait_cycles(2);
    running = 1'b1;

    run_test(test_name);
    finish_test();
  end

endmodule
