// =============================================================================
// opd_axi_rd_split.sv : read ID and burst tables, line split
// =============================================================================

module opd_axi_rd_split
  import opd_pkg::*;
#(
    parameter int unsigned PortIdx    = 0,
    parameter int unsigned RobEntries = RobDepth,
    parameter int unsigned Bursts     = PortBursts
) (
    input logic     clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input opd_map_t map_i,
    // The interleave bits are used by the ROB
    // verilator lint_off UNUSEDSIGNAL
    input opd_qos_t qos_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     enable_i,

    // AXI read address
    input  logic        ar_valid_i,
    // Lock, cache, prot and region do not change the access
    // verilator lint_off UNUSEDSIGNAL
    input  opd_axi_ax_t ar_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        ar_ready_o,

    // New burst toward the ROB
    output logic                        alloc_valid_o,
    output logic        [BurstIdxW-1:0] alloc_burst_o,
    output logic        [  PortIdW-1:0] alloc_tid_o,
    output opd_axi_ax_t                 alloc_ar_o,
    output logic                        alloc_decerr_o,

    // Table view for the R side
    output logic [PortIds-1:0]                id_valid_o,
    output logic [PortIds-1:0]                id_urgent_o,
    output logic [PortIds-1:0][BurstIdxW-1:0] r_head_o,
    output logic [ Bursts-1:0]                split_done_o,
    output logic [ Bursts-1:0]                has_next_o,
    output logic [ Bursts-1:0][BurstIdxW-1:0] next_o,

    // R side events
    input logic                 r_done_i,
    input logic [BurstIdxW-1:0] r_done_burst_i,
    input logic                 r_busy_i,
    input logic [BurstIdxW-1:0] r_burst_i,
    input logic                 r_starved_i,
    input logic                 r_lend_i,
    // older_i[b][c] is set when burst c entered before burst b
    input logic [   Bursts-1:0] older_i       [Bursts],

    // ROB slot allocation
    input  logic [    RobIdxW:0] rob_free_i,
    input  logic                 rob_normal_room_i,
    input  logic [  RobIdxW-1:0] rob_slot_i,
    output logic                 grant_o,
    output logic [BurstIdxW-1:0] grant_burst_o,
    output logic                 grant_urgent_o,
    output logic                 early_slot_valid_o,
    output logic [  RobIdxW-1:0] early_slot_o,

    // Line offer
    output logic         rd_line_valid_o,
    output opd_rd_line_t rd_line_o,
    input  logic         rd_line_ready_i,

    // Class lent to queued reads
    output opd_rd_lend_t rd_lend_o
);

  localparam int unsigned PageW = 12;
  localparam int unsigned VisitW = AxiLenW;
  localparam int unsigned WrapLineW = 3;
  localparam int unsigned CntW = 6;
  localparam int unsigned BurstCntW = BurstIdxW + 1;

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic                           take;
  logic                           in_valid_q;
  opd_axi_ax_t                    in_ar_q;
  logic                           in_decerr_q;
  logic           [LineAddrW-1:0] in_start_line;
  logic           [   VisitW-1:0] in_last_visit;
  logic           [WrapLineW-1:0] in_wrap_lines;
  opd_axi_burst_e                 in_burst;
  logic                           ar_decerr;

  opd_axi_rd_in #(
      .PageW    (PageW),
      .VisitW   (VisitW),
      .WrapLineW(WrapLineW)
  ) u_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .map_i       (map_i),
      .enable_i    (enable_i),
      .ar_valid_i  (ar_valid_i),
      .ar_i        (ar_i),
      .ar_ready_o  (ar_ready_o),
      .ar_decerr_o (ar_decerr),
      .take_i      (take),
      .in_valid_o  (in_valid_q),
      .in_ar_o     (in_ar_q),
      .in_decerr_o (in_decerr_q),
      .start_line_o(in_start_line),
      .last_visit_o(in_last_visit),
      .wrap_lines_o(in_wrap_lines),
      .burst_o     (in_burst)
  );

  // ===========================================================================
  // Tables
  // ===========================================================================

  // ID entries
  logic           [  PortIds-1:0]                id_valid_q;
  logic           [  PortIds-1:0][   AxiIdW-1:0] id_q;
  logic           [  PortIds-1:0]                split_any_q;
  logic           [  PortIds-1:0][BurstIdxW-1:0] split_head_q;
  logic           [  PortIds-1:0][BurstIdxW-1:0] r_head_q;
  logic           [  PortIds-1:0][BurstIdxW-1:0] tail_q;
  logic           [  PortIds-1:0][     CntW-1:0] urgent_cnt_q;
  logic           [  PortIds-1:0][     CntW-1:0] normal_cnt_q;
  logic           [  PortIds-1:0]                lent_q;
  logic           [  PortIds-1:0]                id_urgent;
  logic           [  PortIds-1:0][     CntW-1:0] usplit_cnt_q;
  logic           [  PortIds-1:0]                split_urgent;

  // Burst entries
  logic           [   Bursts-1:0]                b_valid_q;
  logic           [   Bursts-1:0][  PortIdW-1:0] b_tid_q;
  logic           [   Bursts-1:0][BurstIdxW-1:0] b_next_q;
  logic           [   Bursts-1:0]                b_has_next_q;
  logic           [   Bursts-1:0]                b_urgent_q;
  logic           [   Bursts-1:0]                b_split_done_q;
  logic           [   Bursts-1:0][LineAddrW-1:0] b_line_q;
  logic           [   Bursts-1:0][   VisitW-1:0] b_visit_q;
  logic           [   Bursts-1:0][   VisitW-1:0] b_last_visit_q;
  logic           [   Bursts-1:0][WrapLineW-1:0] b_wrap_lines_q;
  opd_axi_burst_e [   Bursts-1:0]                b_burst_q;
  logic           [   Bursts-1:0][     AgeW-1:0] b_stamp_q;
  logic           [   Bursts-1:0][          1:0] b_epoch_q;
  logic           [BurstCntW-1:0]                bursts_q;
  logic           [     AgeW-1:0]                now_q;

  // An ID is urgent on R while it has an urgent burst outstanding. The split
  // takes a burst in the urgent class only while an urgent burst of its ID is
  // at or behind the split head, so the burst is that one or older and lent. A
  // younger normal burst stays normal, because it would keep its reserved
  // slots after the urgent burst leaves R. A DECERR burst counts until the
  // split head passes it.
  for (genvar e = 0; e < PortIds; e++) begin : g_id_urgent
    assign id_urgent[e]    = (urgent_cnt_q[e] != '0) || lent_q[e];
    assign split_urgent[e] = (usplit_cnt_q[e] != '0) || lent_q[e];
  end

  // ===========================================================================
  // Admission
  // ===========================================================================

  logic                 in_urgent;
  logic [  PortIds-1:0] hit_vec;
  logic                 hit;
  logic [  PortIdW-1:0] hit_idx;
  logic                 id_free_any;
  logic [  PortIdW-1:0] id_free_idx;
  logic                 burst_free_any;
  logic [BurstIdxW-1:0] burst_free_idx;
  logic [    PortIdW:0] normal_ids;
  logic                 burst_ok;
  logic                 id_ok;
  logic [  PortIdW-1:0] new_tid;
  logic [BurstIdxW-1:0] new_burst;

  logic                 ar_fire;
  logic                 ar_urgent;
  logic                 in_urgent_q;

  // The class is decided as the request enters the input register
  assign ar_fire = ar_valid_i && ar_ready_o;
  assign ar_urgent = (qos_i.urgent_port_en && (qos_i.urgent_port == PortW'(PortIdx))) ||
                     (qos_i.qos_en && (ar_i.qos > qos_i.qos_thresh));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_urgent_q <= 1'b0;
    end else if (ar_fire) begin
      in_urgent_q <= ar_urgent;
    end
  end

  assign in_urgent = in_urgent_q;

  always_comb begin
    hit_vec     = '0;
    hit_idx     = '0;
    id_free_any = 1'b0;
    id_free_idx = '0;
    normal_ids  = '0;
    for (int e = PortIds - 1; e >= 0; e--) begin
      hit_vec[e] = id_valid_q[e] && (id_q[e] == in_ar_q.id);
      if (hit_vec[e]) begin
        hit_idx = PortIdW'(e);
      end
      if (!id_valid_q[e]) begin
        id_free_any = 1'b1;
        id_free_idx = PortIdW'(e);
      end
      normal_ids = normal_ids + (PortIdW + 1)'(normal_cnt_q[e] != '0);
    end
  end

  assign hit = (hit_vec != '0);

  logic [PortIds-1:0] normal_busy;

  for (genvar e = 0; e < PortIds; e++) begin : g_normal_busy
    assign normal_busy[e] = (normal_cnt_q[e] != '0);
  end

  // A free entry is never on the split list, so either class can take it
  always_comb begin
    burst_free_any = 1'b0;
    burst_free_idx = '0;
    for (int b = Bursts - 1; b >= 0; b--) begin
      if (!b_valid_q[b]) begin
        burst_free_any = 1'b1;
        burst_free_idx = BurstIdxW'(b);
      end
    end
  end

  always_comb begin
    burst_ok = burst_free_any && (in_urgent || (bursts_q < BurstCntW'(Bursts - UrgentBurstRsv)));
    if (hit) begin
      id_ok = in_urgent || ((hit_vec & normal_busy) != '0) ||
              (normal_ids < (PortIdW + 1)'(PortIds - UrgentIdRsv));
    end else begin
      id_ok = id_free_any && (in_urgent || (normal_ids < (PortIdW + 1)'(PortIds - UrgentIdRsv)));
    end
  end

  assign take           = in_valid_q && burst_ok && id_ok;
  assign new_tid        = hit ? hit_idx : id_free_idx;
  assign new_burst      = burst_free_idx;

  assign alloc_valid_o  = take;
  assign alloc_burst_o  = new_burst;
  assign alloc_tid_o    = new_tid;
  assign alloc_ar_o     = in_ar_q;
  assign alloc_decerr_o = in_decerr_q;

  // ===========================================================================
  // Cursors
  // ===========================================================================

  logic                 fifo_empty;
  logic                 fifo_push;
  logic                 fifo_pop;
  logic                 fifo_unlink;
  logic [BurstIdxW-1:0] fifo_head;
  logic                 ucur_valid_q;
  logic [BurstIdxW-1:0] ucur_q;
  logic [   Bursts-1:0] ucur_hot_q;
  logic                 upick_any;
  logic [  PortIdW-1:0] ucur_tid;
  logic [  PortIdW-1:0] ncur_tid;
  logic                 ucur_live;
  logic                 ncur_live;
  logic                 ucur_skip;

  // The head of the normal list is registered with a one-hot copy
  logic [   Bursts-1:0] head_hot_q;

  opd_burst_list #(
      .Bursts(Bursts)
  ) u_normal (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (fifo_push),
      .push_burst_i  (new_burst),
      .pop_i         (fifo_pop),
      .unlink_i      (fifo_unlink),
      .unlink_burst_i(ucur_q),
      .empty_o       (fifo_empty),
      .head_o        (fifo_head),
      .head_hot_o    (head_hot_q)
  );

  // Cursor fields by one-hot select
  logic [LineAddrW-1:0] u_line;
  logic [LineAddrW-1:0] n_line;
  logic [     AgeW-1:0] u_stamp;
  logic [     AgeW-1:0] n_stamp;
  logic [          1:0] u_epoch;
  logic [          1:0] n_epoch;

  always_comb begin
    ucur_tid = '0;
    ncur_tid = '0;
    u_line   = '0;
    n_line   = '0;
    u_stamp  = '0;
    n_stamp  = '0;
    u_epoch  = '0;
    n_epoch  = '0;
    for (int b = 0; b < Bursts; b++) begin
      ucur_tid |= b_tid_q[b] & {PortIdW{ucur_hot_q[b]}};
      ncur_tid |= b_tid_q[b] & {PortIdW{head_hot_q[b]}};
      u_line |= b_line_q[b] & {LineAddrW{ucur_hot_q[b]}};
      n_line |= b_line_q[b] & {LineAddrW{head_hot_q[b]}};
      u_stamp |= b_stamp_q[b] & {AgeW{ucur_hot_q[b]}};
      n_stamp |= b_stamp_q[b] & {AgeW{head_hot_q[b]}};
      u_epoch |= b_epoch_q[b] & {2{ucur_hot_q[b]}};
      n_epoch |= b_epoch_q[b] & {2{head_hot_q[b]}};
    end
  end

  assign ucur_live = ucur_valid_q && ((b_split_done_q & ucur_hot_q) == '0);
  assign ucur_skip = ucur_valid_q && ((b_split_done_q & ucur_hot_q) != '0);

  // Burst flags for the FIFO head, formed from registers so that the head
  // index selects single bits. A split head always names a burst of its own
  // ID, so marking every split head is the same as looking up the head of
  // the burst's ID.
  logic [Bursts-1:0] split_head_vec;
  logic [Bursts-1:0] b_id_urgent;

  always_comb begin
    split_head_vec = '0;
    for (int e = 0; e < PortIds; e++) begin
      if (split_any_q[e]) begin
        split_head_vec[split_head_q[e]] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < Bursts; b++) begin : g_burst_view
    assign b_id_urgent[b] = split_urgent[b_tid_q[b]];
  end

  // The list head is split only as the oldest unsplit burst of its ID
  assign ncur_live = !fifo_empty && ((split_head_vec & head_hot_q) != '0) &&
                     !(ucur_valid_q && ((ucur_hot_q & head_hot_q) != '0));

  // Some urgent ID waits for the urgent cursor
  always_comb begin
    upick_any = 1'b0;
    for (int e = 0; e < PortIds; e++) begin
      if (split_urgent[e] && split_any_q[e]) begin
        upick_any = 1'b1;
      end
    end
  end

  // Urgent split in entry order. The candidates are the split heads of the
  // urgent IDs, and the cursor takes the one that entered first, also when it
  // is the normal list head, which normal_cur then leaves. When the cursor
  // finishes its burst, the pick of that cycle replaces it by the next burst
  // of its ID if the ID still has an urgent burst to split.
  logic [   Bursts-1:0] ucand;
  logic [   Bursts-1:0] ucand_after;
  logic [   Bursts-1:0] ucand_sel;
  logic [   Bursts-1:0] usucc;
  logic                 ucur_more;
  logic [   Bursts-1:0] uwin;
  logic                 uwin_any;
  logic [BurstIdxW-1:0] uwin_idx;

  assign ucand = split_head_vec & b_id_urgent & ~b_split_done_q;
  assign ucur_more = lent_q[ucur_tid] ||
                     (usplit_cnt_q[ucur_tid] > CntW'((b_urgent_q & ucur_hot_q) != '0));
  assign usucc = (b_has_next_q[ucur_q] && ucur_more) ? (Bursts'(1) << b_next_q[ucur_q]) : '0;
  assign ucand_after = (ucand & ~ucur_hot_q) | (usucc & ~b_split_done_q);
  assign ucand_sel = ucur_valid_q ? ucand_after : ucand;

  always_comb begin
    uwin_idx = '0;
    for (int b = 0; b < Bursts; b++) begin
      uwin[b] = ucand_sel[b] && ((ucand_sel & older_i[b]) == '0);
      uwin_idx |= BurstIdxW'(b) & {BurstIdxW{uwin[b]}};
    end
  end

  assign uwin_any = (ucand_sel != '0);

  // ===========================================================================
  // Line offer
  // ===========================================================================

  logic                           starved;
  logic                           u_slot;
  logic                           n_slot;
  logic                           u_ok;
  logic                           n_ok;
  logic                           fresh_cls;
  logic                           fresh_ok;
  logic                           from_u;
  logic                           from_n;
  logic                           from_fresh;
  logic           [BurstIdxW-1:0] offer_burst;
  logic                           offer_urgent;
  logic           [LineAddrW-1:0] line;
  logic           [   VisitW-1:0] visit;
  logic           [   VisitW-1:0] last_visit;
  logic           [WrapLineW-1:0] wrap_lines;
  opd_axi_burst_e                 burst;
  logic           [LineAddrW-1:0] next_line;
  logic                           last_line;
  logic           [     AgeW-1:0] age;
  logic           [     AgeW-1:0] u_age;
  logic           [     AgeW-1:0] n_age;
  logic                           grant;
  logic                           offer_valid;
  opd_rd_line_t                   offer;
  logic                           offer_ready;

  assign starved = r_starved_i;

  // The urgent reserve keeps its share of the slots at a reduced ROB
  localparam int unsigned UrgentSlots = RobEntries * RobUrgentRsv / RobDepth;

  // A normal line needs room in the normal share, which the ROB counts by the
  // class each slot was granted in
  function automatic logic slot_ok(logic urgent, logic on_r, logic [RobIdxW:0] free, logic starve,
                                   logic room);
    if (on_r && starve) begin
      return free != '0;
    end else if (urgent) begin
      return starve ? (free >= (RobIdxW + 1)'(2)) : (free != '0);
    end else begin
      return room && (free != '0);
    end
  endfunction

  // Age since table entry, all ones once the counter has wrapped past the stamp
  function automatic logic [AgeW-1:0] age_of(logic [AgeW-1:0] now, logic [AgeW-1:0] stamp,
                                             logic [1:0] epoch);
    if ((epoch >= 2'd2) || ((epoch == 2'd1) && (now >= stamp))) begin
      return '1;
    end
    return now - stamp;
  endfunction

  // While an urgent burst on R has lines to split, other lines take a slot
  // only while more than the urgent reserve is free. Each slot that the burst
  // frees then goes back to its own next line, so it keeps its lines in
  // flight, because the bursts that wait for R cannot pass it. Registered, so
  // a change of the burst on R reaches the offer a cycle late.
  logic r_feed_q;
  logic r_keep;
  logic n_on_r;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_feed_q <= 1'b0;
    end else begin
      r_feed_q <= r_busy_i && id_urgent[b_tid_q[r_burst_i]] && !b_split_done_q[r_burst_i];
    end
  end

  // A burst keeps the urgent class while it is on urgent_cur, also when its ID
  // stops being urgent, so that two normal bursts are never partly split
  assign u_slot = slot_ok(
      1'b1, r_busy_i && (r_burst_i == ucur_q), rob_free_i, starved, rob_normal_room_i
  );
  assign n_on_r = r_busy_i && (r_burst_i == fifo_head);
  assign n_slot = slot_ok(
      (b_id_urgent & head_hot_q) != '0, n_on_r, rob_free_i, starved, rob_normal_room_i
  );
  assign r_keep = r_feed_q && (rob_free_i <= (RobIdxW + 1)'(UrgentSlots));
  assign u_ok = ucur_live && u_slot && !(r_keep && (r_burst_i != ucur_q));
  assign n_ok = ncur_live && n_slot && !(r_keep && (r_burst_i != fifo_head));

  // A new burst with nothing ahead of it is offered as it enters the tables
  assign fresh_cls = in_urgent || ((hit_vec & split_urgent) != '0);
  assign fresh_ok = take && !in_decerr_q && ((hit_vec & split_any_q) == '0) &&
                    (in_urgent ? (!ucur_valid_q && !upick_any) : fifo_empty) &&
                    !ucur_live && !ncur_live && slot_ok(
      fresh_cls, 1'b0, rob_free_i, starved, rob_normal_room_i
  );

  // The burst on R takes a free slot ahead of urgent_cur. Otherwise a normal
  // burst on R loses each slot it frees to urgent_cur and falls to one line
  // in flight, while the bursts that wait for R hold the rest.
  assign from_u = u_ok && !(n_ok && n_on_r);
  assign from_n = n_ok && (n_on_r || !u_ok);
  assign from_fresh = !u_ok && !n_ok && fresh_ok;

  // Source fields are read before the source is chosen, and the fields
  // toward the arbiter are selected by an AND-OR on the one-hot source,
  // because the choice settles last.
  assign u_age = age_of(now_q, u_stamp, u_epoch);
  assign n_age = age_of(now_q, n_stamp, n_epoch);

  always_comb begin
    line = ({LineAddrW{from_u}} & u_line) |
           ({LineAddrW{from_n}} & n_line) |
           ({LineAddrW{from_fresh}} & in_start_line);
    age = ({AgeW{from_u}} & u_age) | ({AgeW{from_n}} & n_age);
    offer_urgent = from_u || (from_n && ((b_id_urgent & head_hot_q) != '0)) ||
                   (from_fresh && fresh_cls);
  end

  always_comb begin
    offer_burst = fifo_head;
    visit       = b_visit_q[fifo_head];
    last_visit  = b_last_visit_q[fifo_head];
    wrap_lines  = b_wrap_lines_q[fifo_head];
    burst       = b_burst_q[fifo_head];
    if (from_u) begin
      offer_burst = ucur_q;
      visit       = b_visit_q[ucur_q];
      last_visit  = b_last_visit_q[ucur_q];
      wrap_lines  = b_wrap_lines_q[ucur_q];
      burst       = b_burst_q[ucur_q];
    end else if (from_fresh) begin
      offer_burst = new_burst;
      visit       = '0;
      last_visit  = in_last_visit;
      wrap_lines  = in_wrap_lines;
      burst       = in_burst;
    end
  end

  assign last_line = (visit == last_visit);

  always_comb begin
    unique case (burst)
      AxiBurstFixed: next_line = line;
      AxiBurstWrap: begin
        next_line = line;
        next_line[WrapLineW-1:0] = (line[WrapLineW-1:0] & ~wrap_lines) |
                                   ((line[WrapLineW-1:0] + 1'b1) & wrap_lines);
      end
      default:       next_line = {line[LineAddrW-1:LineOffW], line[LineOffW-1:0] + 1'b1};
    endcase
  end

  assign offer_valid = from_u || from_n || from_fresh;
  assign offer.addr = line;
  assign offer.urgent = offer_urgent;
  assign offer.slot = rob_slot_i;
  assign offer.tid    = ({PortIdW{from_u}} & ucur_tid) | ({PortIdW{from_n}} & ncur_tid) |
                        ({PortIdW{from_fresh}} & new_tid);
  assign offer.age = age;

  assign grant = offer_valid && offer_ready;
  assign grant_o = grant;
  assign grant_burst_o = offer_burst;
  assign grant_urgent_o = offer_urgent;

  // ===========================================================================
  // Split events
  // ===========================================================================

  logic fresh_grant;
  logic fresh_done;
  logic u_finish;
  logic u_advance;
  logic n_advance;

  assign fresh_grant = grant && from_fresh;
  assign fresh_done = in_decerr_q || (fresh_grant && last_line);

  // A finished burst moves the split head of its ID on
  assign u_finish = (grant && from_u && last_line) || ucur_skip;
  assign u_advance = (grant && from_u && last_line) ||
                     (ucur_skip && split_any_q[ucur_tid] && (split_head_q[ucur_tid] == ucur_q));
  assign n_advance = grant && from_n && last_line;

  // The normal list holds exactly the normal bursts with lines left to split.
  // A burst leaves it when its last line is granted, from the head or, when
  // the urgent cursor split it, from wherever it stands, so its entry is free
  // for reuse once the burst leaves R.
  assign fifo_push = take && !in_urgent && !fresh_done;
  assign fifo_pop = n_advance;
  assign fifo_unlink = grant && from_u && last_line && ((b_urgent_q & ucur_hot_q) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ucur_valid_q <= 1'b0;
      ucur_q       <= '0;
      ucur_hot_q   <= Bursts'(1);
    end else begin
      if (ucur_valid_q) begin
        if (u_finish) begin
          ucur_valid_q <= uwin_any;
          if (uwin_any) begin
            ucur_q     <= uwin_idx;
            ucur_hot_q <= uwin;
          end
        end
      end else if (uwin_any) begin
        ucur_valid_q <= 1'b1;
        ucur_q       <= uwin_idx;
        ucur_hot_q   <= uwin;
      end else if (fresh_grant && in_urgent && !last_line) begin
        ucur_valid_q <= 1'b1;
        ucur_q       <= new_burst;
        ucur_hot_q   <= Bursts'(1) << new_burst;
      end
    end
  end

  // ===========================================================================
  // Table update
  // ===========================================================================

  logic [PortIdW-1:0] done_tid;
  logic               lend_rise;
  logic [PortIdW-1:0] r_tid;
  logic [PortIds-1:0] done_vec;

  assign done_tid = b_tid_q[r_done_burst_i];
  assign r_tid = b_tid_q[r_burst_i];
  assign lend_rise = r_lend_i && r_busy_i && !lent_q[r_tid] &&
                     !(r_done_i && (r_done_burst_i == r_burst_i));
  assign done_vec = r_done_i ? (PortIds'(1) << done_tid) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_valid_q   <= '0;
      id_q         <= '0;
      split_any_q  <= '0;
      split_head_q <= '0;
      r_head_q     <= '0;
      tail_q       <= '0;
      urgent_cnt_q <= '0;
      normal_cnt_q <= '0;
      usplit_cnt_q <= '0;
      lent_q       <= '0;
    end else begin
      for (int e = 0; e < PortIds; e++) begin
        logic                 done_here;
        logic                 new_here;
        logic                 hit_here;
        logic                 head_moves;
        logic [BurstIdxW-1:0] head_from;
        logic                 on_chain;

        done_here = r_done_i && (done_tid == PortIdW'(e));
        new_here  = take && (new_tid == PortIdW'(e));
        hit_here  = new_here && hit;

        // Burst left R
        if (done_here) begin
          lent_q[e] <= 1'b0;
          if (b_has_next_q[r_done_burst_i]) begin
            r_head_q[e] <= b_next_q[r_done_burst_i];
          end else begin
            id_valid_q[e] <= 1'b0;
          end
        end

        // Class lent to the burst that holds R
        if (lend_rise && (r_tid == PortIdW'(e))) begin
          lent_q[e] <= 1'b1;
        end

        // Split head. A DECERR burst is on no list, so as split head it is
        // passed in the next cycle, also when it leaves R in that cycle.
        head_moves = 1'b0;
        head_from  = split_head_q[e];
        if (u_advance && (ucur_tid == PortIdW'(e))) begin
          head_moves = 1'b1;
          head_from  = ucur_q;
        end else if (n_advance && (ncur_tid == PortIdW'(e))) begin
          head_moves = 1'b1;
          head_from  = fifo_head;
        end else if (split_any_q[e] && b_split_done_q[split_head_q[e]]) begin
          head_moves = 1'b1;
        end
        // The new burst is reached by the split head, or is the head itself
        on_chain = !fresh_done ||
                   (hit_here && split_any_q[e] && !(head_moves && !b_has_next_q[head_from]));

        if (head_moves) begin
          if (b_has_next_q[head_from]) begin
            split_head_q[e] <= b_next_q[head_from];
          end else begin
            split_any_q[e] <= 1'b0;
          end
        end

        // New burst
        if (new_here) begin
          id_valid_q[e] <= 1'b1;
          id_q[e]       <= in_ar_q.id;
          tail_q[e]     <= new_burst;
          if (!hit || (done_here && !b_has_next_q[r_done_burst_i])) begin
            r_head_q[e] <= new_burst;
          end
          if (!fresh_done && (!hit_here || !split_any_q[e] ||
                              (head_moves && !b_has_next_q[head_from]))) begin
            split_any_q[e]  <= 1'b1;
            split_head_q[e] <= new_burst;
          end else if (!hit_here) begin
            split_any_q[e] <= 1'b0;
          end
        end

        // Burst counts by class
        urgent_cnt_q[e] <= urgent_cnt_q[e] + CntW'(new_here && in_urgent) -
                           CntW'(done_here && b_urgent_q[r_done_burst_i]);
        normal_cnt_q[e] <= normal_cnt_q[e] + CntW'(new_here && !in_urgent) -
                           CntW'(done_here && !b_urgent_q[r_done_burst_i]);
        usplit_cnt_q[e] <= usplit_cnt_q[e] + CntW'(new_here && in_urgent && on_chain) -
                           CntW'(head_moves && b_urgent_q[head_from]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q      <= '0;
      b_tid_q        <= '0;
      b_next_q       <= '0;
      b_has_next_q   <= '0;
      b_urgent_q     <= '0;
      b_split_done_q <= '0;
      b_line_q       <= '0;
      b_visit_q      <= '0;
      b_last_visit_q <= '0;
      b_wrap_lines_q <= '0;
      b_burst_q      <= '{default: AxiBurstIncr};
      b_stamp_q      <= '0;
      b_epoch_q      <= '0;
      bursts_q       <= '0;
      now_q          <= '0;
    end else begin
      now_q    <= now_q + 1'b1;
      bursts_q <= bursts_q + BurstCntW'(take) - BurstCntW'(r_done_i);

      for (int b = 0; b < Bursts; b++) begin
        if (b_valid_q[b] && (now_q == '1) && (b_epoch_q[b] != 2'd3)) begin
          b_epoch_q[b] <= b_epoch_q[b] + 1'b1;
        end
      end

      // Line granted
      if (grant && !from_fresh) begin
        b_line_q[offer_burst]  <= next_line;
        b_visit_q[offer_burst] <= visit + 1'b1;
        if (last_line) begin
          b_split_done_q[offer_burst] <= 1'b1;
        end
      end

      if (r_done_i) begin
        b_valid_q[r_done_burst_i] <= 1'b0;
      end

      // New burst, linked behind the youngest burst of its ID
      if (take) begin
        if (hit) begin
          b_next_q[tail_q[hit_idx]]     <= new_burst;
          b_has_next_q[tail_q[hit_idx]] <= 1'b1;
        end
        b_valid_q[new_burst] <= 1'b1;
        b_tid_q[new_burst] <= new_tid;
        b_has_next_q[new_burst] <= 1'b0;
        b_urgent_q[new_burst] <= in_urgent;
        b_split_done_q[new_burst] <= fresh_done;
        b_line_q[new_burst] <= fresh_grant ? next_line : in_start_line;
        b_visit_q[new_burst] <= VisitW'(fresh_grant);
        b_last_visit_q[new_burst] <= in_last_visit;
        b_wrap_lines_q[new_burst] <= in_wrap_lines;
        b_burst_q[new_burst] <= in_burst;
        b_stamp_q[new_burst] <= now_q;
        b_epoch_q[new_burst] <= '0;
      end
    end
  end

  // ===========================================================================
  // Lend notice
  // ===========================================================================

  // An urgent burst that joins an outstanding ID goes first, then the owed
  // lends lowest entry first, then a lend to the burst on R in its own cycle.
  // An owed notice is dropped when its ID entry is freed, so that it never
  // reaches the next ID of the entry.
  logic [PortIds-1:0] owed_q;
  logic [PortIds-1:0] owed_new;
  logic [PortIds-1:0] owed_sent;
  logic [PortIds-1:0] id_freed;
  logic [PortIdW-1:0] owed_idx;
  logic               ar_lend;
  logic               rise_now;

  assign ar_lend  = take && in_urgent && hit;
  assign rise_now = lend_rise && !ar_lend && (owed_q == '0);
  assign owed_new = (lend_rise && !rise_now ? PortIds'(1) : '0) << r_tid;
  assign id_freed = (r_done_i && !b_has_next_q[r_done_burst_i]) ? done_vec : '0;

  always_comb begin
    owed_idx = '0;
    for (int e = PortIds - 1; e >= 0; e--) begin
      if (owed_q[e]) begin
        owed_idx = PortIdW'(e);
      end
    end
  end

  assign owed_sent = (!ar_lend && (owed_q != '0)) ? (PortIds'(1) << owed_idx) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_lend_o <= '0;
      owed_q    <= '0;
    end else begin
      owed_q <= ((owed_q & ~owed_sent) | owed_new) & ~id_freed;
      if (ar_lend) begin
        rd_lend_o.valid <= 1'b1;
        rd_lend_o.tid   <= hit_idx;
      end else if (owed_q != '0) begin
        rd_lend_o.valid <= 1'b1;
        rd_lend_o.tid   <= owed_idx;
      end else if (rise_now) begin
        rd_lend_o.valid <= 1'b1;
        rd_lend_o.tid   <= r_tid;
      end else begin
        rd_lend_o.valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Early first line
  // ===========================================================================

  logic                       split_idle;
  logic         [PortIds-1:0] ar_hit_vec;
  logic                       ar_hit;
  logic         [PortIdW-1:0] ar_hit_idx;
  logic                       ar_burst_free;
  logic                       ar_burst_ok;
  logic                       ar_id_ok;
  logic                       ar_cls;
  logic                       ar_slot_ok;
  logic                       early_load;
  opd_rd_line_t               early_line;
  logic                       line_valid_q;
  opd_rd_line_t               line_q;
  logic                       early_q;

  // With the split idle and no burst leaving R, the tables hold still for a
  // cycle, so the admission of the next cycle can be made on the AR channel
  assign split_idle = !in_valid_q && !ucur_valid_q && fifo_empty && (split_any_q == '0) &&
                      !r_done_i && !lend_rise;

  always_comb begin
    ar_hit_vec = '0;
    ar_hit_idx = '0;
    for (int e = PortIds - 1; e >= 0; e--) begin
      ar_hit_vec[e] = id_valid_q[e] && (id_q[e] == ar_i.id);
      if (ar_hit_vec[e]) begin
        ar_hit_idx = PortIdW'(e);
      end
    end
  end

  assign ar_hit = (ar_hit_vec != '0);
  assign ar_burst_free = (b_valid_q != '1);
  assign ar_burst_ok = ar_burst_free &&
                       (ar_urgent || (bursts_q < BurstCntW'(Bursts - UrgentBurstRsv)));

  always_comb begin
    if (ar_hit) begin
      ar_id_ok = ar_urgent || ((ar_hit_vec & normal_busy) != '0) ||
                 (normal_ids < (PortIdW + 1)'(PortIds - UrgentIdRsv));
    end else begin
      ar_id_ok = id_free_any && (ar_urgent || (normal_ids < (PortIdW + 1)'(PortIds - UrgentIdRsv)));
    end
  end

  // The starved rule is not known a cycle ahead, so an urgent line asks for two slots
  assign ar_cls = ar_urgent || ((ar_hit_vec & split_urgent) != '0);
  assign ar_slot_ok = ar_cls ? (rob_free_i >= (RobIdxW + 1)'(2)) :
                               (rob_normal_room_i && (rob_free_i != '0));

  assign early_load = ar_fire && split_idle && !ar_decerr && ar_burst_ok && ar_id_ok &&
                      ar_slot_ok && (!line_valid_q || rd_line_ready_i);

  always_comb begin
    early_line.addr   = ar_i.addr[AxiAddrW-1:LineOffW];
    early_line.urgent = ar_cls;
    early_line.slot   = rob_slot_i;
    early_line.tid    = ar_hit ? ar_hit_idx : id_free_idx;
    early_line.age    = '0;
  end

  // ===========================================================================
  // Offer register
  // ===========================================================================

  logic line_load;

  // A line sent early is taken from the split in the cycle after, without a
  // load, because it is already in the register
  assign line_load   = (!line_valid_q || rd_line_ready_i) && !early_q;
  assign offer_ready = line_load || early_q;

  // A held normal line takes the urgent class of the line behind it or of its
  // ID, so it never holds back an urgent line of its port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= 1'b0;
      line_q       <= '0;
      early_q      <= 1'b0;
    end else begin
      early_q <= early_load;
      if (early_load) begin
        line_valid_q <= 1'b1;
        line_q       <= early_line;
      end else if (line_load) begin
        line_valid_q <= offer_valid;
        line_q       <= offer;
      end else begin
        if (rd_line_ready_i) begin
          line_valid_q <= 1'b0;
        end
        if ((offer_valid && offer.urgent) || split_urgent[line_q.tid]) begin
          line_q.urgent <= 1'b1;
        end
      end
    end
  end

  assign rd_line_valid_o    = line_valid_q;
  assign rd_line_o          = line_q;
  assign early_slot_valid_o = early_q;
  assign early_slot_o       = line_q.slot;

  // ===========================================================================
  // Table view
  // ===========================================================================

  assign id_valid_o         = id_valid_q;
  assign id_urgent_o        = id_urgent;
  assign r_head_o           = r_head_q;
  assign split_done_o       = b_split_done_q;
  assign has_next_o         = b_has_next_q;
  assign next_o             = b_next_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Table invariants
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !b_valid_q[new_burst]);

  a_done_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_done_i |-> b_valid_q[r_done_burst_i] && id_valid_q[done_tid] &&
                 (r_head_q[done_tid] == r_done_burst_i));

  a_no_burst_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) BurstCntW'($countones(
      b_valid_q
  )) == bursts_q);

  // The normal list head is a normal burst with lines left to split, and a
  // burst leaves the list by its last line
  a_list_head_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fifo_empty |-> b_valid_q[fifo_head] && !b_urgent_q[fifo_head] &&
                    !b_split_done_q[fifo_head]);

  a_list_split_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant && !from_fresh && last_line && !b_urgent_q[offer_burst] |-> fifo_pop || fifo_unlink);

  a_normal_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    normal_ids <= (PortIdW + 1)'(PortIds - UrgentIdRsv));

  // The split head of an ID is one of its outstanding bursts
  for (genvar e = 0; e < PortIds; e++) begin : g_head_chk
    a_split_head_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      split_any_q[e] |-> id_valid_q[e] && b_valid_q[split_head_q[e]] &&
                         (b_tid_q[split_head_q[e]] == PortIdW'(e)));
  end

  // Lines of one ID leave in entry order
  a_split_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant && !from_fresh |->
      split_any_q[b_tid_q[offer_burst]] && (split_head_q[b_tid_q[offer_burst]] == offer_burst));

  // Urgent bursts not yet passed by the split head: at least the unsplit ones,
  // at most the outstanding ones
  for (genvar e = 0; e < PortIds; e++) begin : g_usplit_chk
    logic [Bursts-1:0] usplit_vec;
    for (genvar b = 0; b < Bursts; b++) begin : g_vec
      assign usplit_vec[b] = b_valid_q[b] && b_urgent_q[b] && !b_split_done_q[b] &&
                             (b_tid_q[b] == PortIdW'(e));
    end
    a_usplit_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (usplit_cnt_q[e] >= CntW'($countones(
        usplit_vec
    ))) && (usplit_cnt_q[e] <= urgent_cnt_q[e]));
  end

  // The urgent cursor takes the candidate that entered first
  a_ucur_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ucur_valid_q && uwin_any |-> $onehot(
      uwin
  ));

  // One-hot copy of the urgent cursor
  a_ucur_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ucur_hot_q == (Bursts'(1) << ucur_q));

  a_grant_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_line_ready_i |-> line_valid_q);

  // The early line is the fresh offer of the cycle after
  a_early_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    early_q |-> offer_valid && from_fresh && (offer.addr == line_q.addr) &&
                (offer.tid == line_q.tid) && (offer.slot == line_q.slot) && (offer.age == '0));

  a_early_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    early_q |-> offer.urgent == line_q.urgent);

  a_early_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_load |-> !offer_valid);

  // Every lend that raises an ID and is not sent at once is owed a notice
  for (genvar e = 0; e < PortIds; e++) begin : g_lend_chk
    a_lend_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lend_rise && !rise_now && (r_tid == PortIdW'(e)) |=> owed_q[e] || !id_valid_q[e]);

    a_owed_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q[e] |-> id_valid_q[e]);
  end

  // An urgent burst on R with lines to split is the only burst given slots
  // from the urgent reserve
  a_feed_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant && !from_fresh && r_keep |-> offer_burst == r_burst_i);

  // A class is only ever raised while a line waits
  logic         held_q;
  opd_rd_line_t held_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      held_line_q <= '0;
    end else begin
      held_q      <= line_valid_q && !rd_line_ready_i;
      held_line_q <= line_q;
    end
  end

  a_held_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q |-> line_valid_q && (line_q.addr == held_line_q.addr) &&
               (line_q.tid == held_line_q.tid) && (line_q.slot == held_line_q.slot) &&
               (line_q.age == held_line_q.age) && (line_q.urgent || !held_line_q.urgent));
`endif

endmodule
