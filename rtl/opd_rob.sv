// =============================================================================
// opd_rob.sv : read reorder buffer and R channel
// =============================================================================

module opd_rob
  import opd_pkg::*;
#(
    parameter int unsigned PortIdx    = 0,
    parameter int unsigned RobEntries = RobDepth,
    parameter int unsigned Bursts     = PortBursts
) (
    input logic clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // New bursts
    input logic                        alloc_valid_i,
    input logic        [BurstIdxW-1:0] alloc_burst_i,
    input logic        [  PortIdW-1:0] alloc_tid_i,
    // Only the fields that place the beats are kept
    // verilator lint_off UNUSEDSIGNAL
    input opd_axi_ax_t                 alloc_ar_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                        alloc_decerr_i,

    // Table view
    input logic [PortIds-1:0]                id_valid_i,
    input logic [PortIds-1:0]                id_urgent_i,
    input logic [PortIds-1:0][BurstIdxW-1:0] r_head_i,
    input logic [ Bursts-1:0]                split_done_i,
    input logic [ Bursts-1:0]                has_next_i,
    input logic [ Bursts-1:0][BurstIdxW-1:0] next_i,
    input logic                              interleave_i,

    // Slot allocation
    input  logic                 grant_i,
    input  logic [BurstIdxW-1:0] grant_burst_i,
    input  logic                 grant_urgent_i,
    input  logic                 early_slot_valid_i,
    input  logic [  RobIdxW-1:0] early_slot_i,
    output logic [  RobIdxW-1:0] alloc_slot_o,
    output logic [    RobIdxW:0] free_o,
    output logic                 normal_room_o,

    // R side state
    output logic                 r_done_o,
    output logic [BurstIdxW-1:0] r_done_burst_o,
    output logic                 r_busy_o,
    output logic [BurstIdxW-1:0] r_burst_o,
    output logic                 r_starved_o,
    output logic                 r_lend_o,

    // Entry order of the bursts for the urgent split
    output logic [Bursts-1:0] older_o[Bursts],

    // Returned lines
    // Address, correctable flags and write index are not needed by a port
    // verilator lint_off UNUSEDSIGNAL
    input opd_rret_t rret_i,
    input logic      rret_next_valid_i,
    input opd_rtag_t rret_next_i,
    // verilator lint_on UNUSEDSIGNAL

    // AXI read data
    output opd_axi_r_t r_o,
    output logic       r_valid_o,
    input  logic       r_ready_i
);

  localparam int unsigned PageW = 12;
  localparam int unsigned HalfW = LineW / 2;
  localparam int unsigned CountW = RobIdxW + 1;
  localparam int unsigned SlotAddrW = $clog2(RobEntries);
  localparam int unsigned WordsPerHalf = BurstLen / 2;
  localparam int unsigned WrapMaskW = 9;
  localparam int unsigned ParkDepth = PortIds - 1;

  // The urgent reserve keeps its share of the slots at a reduced ROB
  localparam int unsigned UrgentSlots = RobEntries * RobUrgentRsv / RobDepth;

  // Lines held filled before a burst with unsplit lines may start on R. It
  // stays within the normal share and within the urgent reserve, so that a
  // normal burst and a lent burst can each reach it alone, and the bursts of
  // the two split cursors must not fill the ROB while both are below it.
  localparam int unsigned HalfSlots = (RobEntries + 1) / 2;
  localparam int unsigned NormalSlots = RobEntries - UrgentSlots;
  localparam int unsigned ShareCap = (UrgentSlots < NormalSlots) ? UrgentSlots : NormalSlots;
  localparam int unsigned StartCap = (HalfSlots < ShareCap) ? HalfSlots : ShareCap;
  localparam int unsigned StartLines = (LongStart < StartCap) ? LongStart : StartCap;

  typedef struct packed {
    logic [AxiIdW-1:0]    id;
    logic [PageW-1:0]     addr;
    logic [AxiLenW-1:0]   len;
    logic [2:0]           size;
    opd_axi_burst_e       burst;
    logic [WrapMaskW-1:0] wrap_mask;
    logic                 decerr;
  } burst_t;

  typedef struct packed {
    logic [BurstIdxW-1:0] burst;
    logic [PortIdW-1:0]   tid;
    burst_t               rec;
    logic [RobIdxW-1:0]   slot;
    logic                 slot_ok;
    logic                 started;
    logic [PageW-1:0]     addr;
    logic [AxiLenW-1:0]   left;
  } park_t;

  // ===========================================================================
  // Burst records
  // ===========================================================================

  burst_t                           burst_in;
  burst_t [Bursts-1:0]              rec_q;
  logic   [Bursts-1:0][PortIdW-1:0] tid_q;
  logic   [Bursts-1:0]              older_q      [Bursts];
  logic   [Bursts-1:0][ CountW-1:0] held_q;
  logic   [Bursts-1:0]              empty_q;
  logic   [Bursts-1:0][ CountW-1:0] filled_cnt_q;
  logic   [Bursts-1:0][RobIdxW-1:0] first_slot_q;
  logic   [Bursts-1:0][RobIdxW-1:0] last_slot_q;
  logic   [Bursts-1:0]              complete;

  assign burst_in.id = alloc_ar_i.id;
  assign burst_in.addr = alloc_ar_i.addr[PageW-1:0];
  assign burst_in.len = alloc_ar_i.len;
  assign burst_in.size = alloc_ar_i.size;
  assign burst_in.burst = alloc_ar_i.burst;
  assign burst_in.decerr = alloc_decerr_i;

  // Bits below the beat size are zero in both wrap terms, so len << size is a
  // sufficient mask for the legal lengths 2, 4, 8 and 16
  assign burst_in.wrap_mask = (alloc_ar_i.burst == AxiBurstWrap) ?
      WrapMaskW'(PageW'(alloc_ar_i.len) << alloc_ar_i.size) : '0;

  // older_q[b][c] is set when burst c entered before burst b. A new burst is
  // younger than every other entry, and bits of free entries are never used.
  logic [Bursts-1:0] alloc_vec;

  assign alloc_vec = alloc_valid_i ? (Bursts'(1) << alloc_burst_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '{default: '0};
    end else begin
      for (int b = 0; b < Bursts; b++) begin
        if (alloc_vec[b]) begin
          older_q[b] <= ~alloc_vec;
        end else begin
          older_q[b] <= older_q[b] & ~alloc_vec;
        end
      end
    end
  end

  assign older_o = older_q;

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic [RobEntries-1:0]                free_q;
  logic [    CountW-1:0]                free_cnt_q;
  logic [RobEntries-1:0][BurstIdxW-1:0] slot_burst_q;
  logic [RobEntries-1:0][  RobIdxW-1:0] next_slot_q;
  logic [RobEntries-1:0]                link_q;
  logic [RobEntries-1:0][  RobIdxW-1:0] slot_first_q;
  logic [RobEntries-1:0]                slot_upper_q;
  logic [RobEntries-1:0]                filled_q;
  logic [RobEntries-1:0][          1:0] poison_q;
  logic [   RobIdxW-1:0]                alloc_slot;
  logic                                 rret_hit;
  logic [           1:0]                rret_poison;
  logic [ BurstIdxW-1:0]                rret_burst;
  logic                                 ret_hit_q;
  logic [RobEntries-1:0]                ret_slot_hot_q;
  logic [    Bursts-1:0]                ret_burst_hot_q;
  logic [ BurstIdxW-1:0]                ret_burst_q;
  logic                                 slot_free;
  logic [   RobIdxW-1:0]                slot_q;
  logic                                 slot_ok_q;

  assign rret_hit = ret_hit_q;
  assign rret_burst = ret_burst_q;

  assign rret_poison[0] = |rret_i.ue[WordsPerHalf-1:0];
  assign rret_poison[1] = |rret_i.ue[BurstLen-1:WordsPerHalf];

  // A line sent ahead of its burst keeps the slot it was offered with
  always_comb begin
    alloc_slot = '0;
    for (int s = RobEntries - 1; s >= 0; s--) begin
      if (free_q[s]) begin
        alloc_slot = RobIdxW'(s);
      end
    end
    if (early_slot_valid_i) begin
      alloc_slot = early_slot_i;
    end
  end

  assign alloc_slot_o = alloc_slot;
  assign free_o       = free_cnt_q;

  // Slots granted to normal lines, counted until freed, so that the urgent
  // reserve holds whatever class the line's ID takes later
  logic [RobEntries-1:0] slot_normal_q;
  logic [    CountW-1:0] normal_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_normal_q <= '0;
      normal_held_q <= '0;
    end else begin
      if (grant_i) begin
        slot_normal_q[alloc_slot] <= !grant_urgent_i;
      end
      normal_held_q <= normal_held_q + CountW'(grant_i && !grant_urgent_i) -
                       CountW'(slot_free && slot_normal_q[slot_q]);
    end
  end

  assign normal_room_o = (normal_held_q < CountW'(NormalSlots));

  // A long burst may start with part of its lines. An urgent burst also
  // starts short, with the lines it holds, once it cannot get another slot.
  // Only other urgent bursts can hold it below the threshold, because normal
  // lines stay outside the urgent reserve.
  logic [Bursts-1:0] full_ok;
  logic [Bursts-1:0] start_ok;
  logic              slots_out;

  assign slots_out = (free_cnt_q <= CountW'(1));

  // A burst that has the threshold of its lines filled starts although it
  // takes further slots. Otherwise a burst whose slots come back at the pace
  // of a slow burst on R always has one line in flight and waits for the end
  // of its split.
  for (genvar b = 0; b < Bursts; b++) begin : g_complete
    assign full_ok[b] = split_done_i[b] || (held_q[b] >= CountW'(StartLines));
    assign start_ok[b] = full_ok[b] || (id_urgent_i[tid_q[b]] && !empty_q[b] && slots_out);
    assign complete[b] = ((filled_cnt_q[b] == held_q[b]) && start_ok[b]) ||
                         (filled_cnt_q[b] >= CountW'(StartLines));
  end

  // A cycle late view of full_ok, for the pass on R of a burst that cannot
  // send in full
  logic [Bursts-1:0] full_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_ok_q <= '0;
    end else begin
      full_ok_q <= full_ok;
    end
  end

  // ===========================================================================
  // R pick
  // ===========================================================================

  logic                   cur_valid_q;
  logic   [BurstIdxW-1:0] cur_q;
  logic   [   Bursts-1:0] cur_hot_q;
  logic   [  PortIdW-1:0] cur_tid_q;
  burst_t                 cur_rec_q;
  logic                   burst_done;
  logic                   load;
  logic   [BurstIdxW-1:0] load_burst;
  logic   [  PortIdW-1:0] load_tid;
  logic   [  PortIds-1:0] ready;
  logic   [  PortIds-1:0] short;
  logic                   pick_any;
  logic   [  PortIdW-1:0] pick_idx;
  logic                   pick_valid_q;
  logic                   preempt;
  logic                   resume;
  logic                   line_open_q;
  logic   [  PortIdW-1:0] pick_tid_q;
  logic                   pick_urgent_q;
  logic                   pick_short_q;
  logic                   pick_first_q;
  logic                   pick_top_first_q;

  // Parked bursts, top in entry 0
  park_t  [ParkDepth-1:0] park_q;
  logic   [ParkDepth-1:0] park_valid_q;
  logic   [   Bursts-1:0] park_top_hot_q;
  logic   [  PortIds-1:0] parked_ids_q;
  park_t  [ParkDepth-1:0] park_next;
  park_t                  park_cur;

  // An ID loaded in this cycle is masked, because the pick is used a cycle later
  always_comb begin
    for (int e = 0; e < PortIds; e++) begin
      ready[e] = id_valid_i[e] && complete[r_head_i[e]] &&
                 !(cur_valid_q && (cur_tid_q == PortIdW'(e))) &&
                 !parked_ids_q[e] &&
                 !(load && (load_tid == PortIdW'(e)));
    end
  end

  // A burst that starts short of its lines stalls R between them
  for (genvar e = 0; e < PortIds; e++) begin : g_short
    assign short[e] = !full_ok[r_head_i[e]];
  end

  // Head bursts that entered before the burst on R and before the top parked
  // burst, from registers only
  logic [ Bursts-1:0] before_cur;
  logic [ Bursts-1:0] before_top;
  logic [PortIds-1:0] head_first;
  logic [PortIds-1:0] head_top_first;

  always_comb begin
    before_cur = '0;
    before_top = '0;
    for (int b = 0; b < Bursts; b++) begin
      before_cur |= older_q[b] & {Bursts{cur_hot_q[b]}};
      before_top |= older_q[b] & {Bursts{park_top_hot_q[b]}};
    end
    for (int e = 0; e < PortIds; e++) begin
      head_first[e]     = before_cur[r_head_i[e]];
      head_top_first[e] = before_top[r_head_i[e]];
    end
  end

  // Urgent IDs first, then bursts that can send all their held lines at full
  // rate, then the oldest head burst
  always_comb begin
    pick_any = 1'b0;
    pick_idx = '0;
    for (int e = 0; e < PortIds; e++) begin
      logic best;
      best = ready[e];
      for (int f = 0; f < PortIds; f++) begin
        if ((f != e) && ready[f]) begin
          if ((id_urgent_i[f] && !id_urgent_i[e]) ||
              ((id_urgent_i[f] == id_urgent_i[e]) && ((!short[f] && short[e]) ||
               ((short[f] == short[e]) && older_q[r_head_i[e]][r_head_i[f]])))) begin
            best = 1'b0;
          end
        end
      end
      if (best) begin
        pick_any = 1'b1;
        pick_idx = PortIdW'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q     <= 1'b0;
      pick_tid_q       <= '0;
      pick_urgent_q    <= 1'b0;
      pick_short_q     <= 1'b0;
      pick_first_q     <= 1'b0;
      pick_top_first_q <= 1'b0;
    end else begin
      pick_valid_q  <= pick_any;
      pick_tid_q    <= pick_idx;
      pick_urgent_q <= id_urgent_i[pick_idx];
      pick_short_q  <= short[pick_idx];
      pick_first_q  <= head_first[pick_idx] && !load && !resume;

      // The burst on R becomes the top when it is passed
      if (preempt) begin
        pick_top_first_q <= head_first[pick_idx];
      end else begin
        pick_top_first_q <= head_top_first[pick_idx] && !resume;
      end
    end
  end

  // ===========================================================================
  // Burst load
  // ===========================================================================

  logic                 pick_ok;
  logic [BurstIdxW-1:0] succ;
  logic                 succ_ok;
  logic                 succ_first;
  logic [BurstIdxW-1:0] early_burst;
  logic                 early_ok;
  logic                 early_load;
  logic                 pre_read;
  logic                 pre_q;
  logic [  RobIdxW-1:0] pre_slot;

  assign pick_ok = pick_valid_q && !(cur_valid_q && (cur_tid_q == pick_tid_q)) &&
                   !parked_ids_q[pick_tid_q];

  // The next burst of the same ID follows without a new pick
  assign succ = next_i[cur_q];
  assign succ_ok = burst_done && has_next_i[cur_q] && complete[succ];
  assign succ_first = succ_ok &&
                      (!pick_ok || (id_urgent_i[cur_tid_q] && !pick_urgent_q) ||
                       ((id_urgent_i[cur_tid_q] == pick_urgent_q) &&
                        ((full_ok[succ] && pick_short_q) ||
                         ((full_ok[succ] != pick_short_q) &&
                          older_q[r_head_i[pick_tid_q]][succ]))));

  // A line due on rret in the next cycle that completes the head burst of its ID
  // starts that burst on an idle R
  assign early_burst = slot_burst_q[rret_next_i.slot];
  assign early_ok = rret_next_valid_i && (rret_next_i.dst == DstPort) &&
                    (rret_next_i.port == PortW'(PortIdx)) && !filled_q[rret_next_i.slot] &&
                    !free_q[rret_next_i.slot] &&
                    ((filled_cnt_q[early_burst] + 1'b1 +
                      CountW'(rret_hit && (rret_burst == early_burst))) == held_q[early_burst]) &&
                    start_ok[early_burst] &&
                    id_valid_i[tid_q[early_burst]] &&
                    (r_head_i[tid_q[early_burst]] == early_burst);

  // Valid, slot and burst of the line on rret_i, decoded in the cycle before
  // from the tag on rret_next_i, so the return meets local flops in its own
  // cycle. The valid of rret_i itself is left to the assertions.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_hit_q       <= 1'b0;
      ret_slot_hot_q  <= '0;
      ret_burst_hot_q <= '0;
      ret_burst_q     <= '0;
    end else begin
      ret_hit_q <= rret_next_valid_i && (rret_next_i.dst == DstPort) &&
                   (rret_next_i.port == PortW'(PortIdx));
      for (int s = 0; s < RobEntries; s++) begin
        ret_slot_hot_q[s] <= rret_next_i.slot == RobIdxW'(s);
      end
      for (int b = 0; b < Bursts; b++) begin
        ret_burst_hot_q[b] <= early_burst == BurstIdxW'(b);
      end
      ret_burst_q <= early_burst;
    end
  end

  // An urgent burst takes R from a normal burst between two of its lines, and
  // the normal burst resumes after the last urgent beat. An urgent burst that
  // can send in full also passes an urgent or lent burst that entered after
  // it, or one that cannot send in full and so waits for reads between its
  // lines. A passed burst is pushed on the park stack, whether or not it has
  // passed another itself. pick_first_q is cleared when R changes hands in
  // the pick cycle, pick_top_first_q when the top resumes, and full_ok_q is a
  // cycle late. A stale view only delays a pass to the next line end.
  logic cur_short;
  logic top_short;

  assign cur_short = (cur_hot_q & ~full_ok_q) != '0;
  assign top_short = (park_top_hot_q & ~full_ok_q) != '0;
  assign preempt = interleave_i && cur_valid_q && !line_open_q && pick_ok && pick_urgent_q &&
                   (!id_urgent_i[cur_tid_q] || (!pick_short_q && (pick_first_q || cur_short)));

  always_comb begin
    load       = 1'b0;
    resume     = 1'b0;
    early_load = 1'b0;
    load_burst = r_head_i[pick_tid_q];
    if (preempt) begin
      load = 1'b1;
    end else if (park_valid_q[0]) begin
      if (burst_done) begin
        // The pick goes ahead of the top parked burst only if it would pass it
        if (pick_ok && pick_urgent_q &&
            (!id_urgent_i[park_q[0].tid] ||
             (!pick_short_q && (pick_top_first_q || top_short)))) begin
          load = 1'b1;
        end else begin
          resume = 1'b1;
        end
      end
    end else if (!cur_valid_q || burst_done) begin
      if (succ_first) begin
        load       = 1'b1;
        load_burst = succ;
      end else if (pick_ok) begin
        load = 1'b1;
      end else if (!cur_valid_q && early_ok) begin
        early_load = 1'b1;
        load       = 1'b1;
        load_burst = early_burst;
      end
    end
  end

  assign load_tid = tid_q[load_burst];

  logic               started_q;
  logic [  PageW-1:0] addr_q;
  logic [AxiLenW-1:0] left_q;

  assign r_done_o = burst_done;
  assign r_done_burst_o = cur_q;
  assign r_busy_o = cur_valid_q;
  assign r_burst_o = cur_q;

  // The burst on R holds no slot and still has lines to split. Built from
  // registers only, because the split offer and the port arbiter wait on it.
  assign r_starved_o = cur_valid_q && ((cur_hot_q & empty_q & ~split_done_i) != '0);

  // An urgent ID waits for a burst on R that still waits for its own lines
  assign r_lend_o = !interleave_i && cur_valid_q && pick_valid_q && pick_urgent_q && !id_urgent_i[cur_tid_q] &&
                    !(split_done_i[cur_q] && complete[cur_q]);

  // ===========================================================================
  // Burst and slot update
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q        <= '0;
      tid_q        <= '0;
      held_q       <= '0;
      empty_q      <= '1;
      filled_cnt_q <= '0;
      first_slot_q <= '0;
      last_slot_q  <= '0;
    end else begin
      for (int b = 0; b < Bursts; b++) begin
        logic [CountW-1:0] held;
        logic [CountW-1:0] filled;

        held   = held_q[b];
        filled = filled_cnt_q[b];
        if (alloc_valid_i && (alloc_burst_i == BurstIdxW'(b))) begin
          held   = '0;
          filled = '0;
        end
        if (grant_i && (grant_burst_i == BurstIdxW'(b))) begin
          held = held + 1'b1;
        end
        if (rret_hit && ret_burst_hot_q[b]) begin
          filled = filled + 1'b1;
        end
        if (slot_free && (cur_q == BurstIdxW'(b))) begin
          held   = held - 1'b1;
          filled = filled - 1'b1;
        end
        held_q[b]       <= held;
        empty_q[b]      <= (held == '0);
        filled_cnt_q[b] <= filled;
      end

      if (alloc_valid_i) begin
        rec_q[alloc_burst_i] <= burst_in;
        tid_q[alloc_burst_i] <= alloc_tid_i;
      end

      if (grant_i) begin
        last_slot_q[grant_burst_i] <= alloc_slot;
        if ((held_q[grant_burst_i] == '0) ||
            (alloc_valid_i && (alloc_burst_i == grant_burst_i))) begin
          first_slot_q[grant_burst_i] <= alloc_slot;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      free_cnt_q   <= CountW'(RobEntries);
      slot_burst_q <= '0;
      next_slot_q  <= '0;
      link_q       <= '0;
      slot_first_q <= '0;
      slot_upper_q <= '0;
      filled_q     <= '0;
      poison_q     <= '0;
    end else begin
      free_cnt_q <= free_cnt_q + CountW'(slot_free) - CountW'(grant_i);

      // Slot chain of the granted line
      if (grant_i) begin
        free_q[alloc_slot] <= 1'b0;
        slot_burst_q[alloc_slot] <= grant_burst_i;
        link_q[alloc_slot] <= 1'b0;
        slot_first_q[alloc_slot] <= ((held_q[grant_burst_i] == '0) ||
                                     (alloc_valid_i && (alloc_burst_i == grant_burst_i))) ?
            alloc_slot : first_slot_q[grant_burst_i];
        slot_upper_q[alloc_slot] <= (alloc_valid_i && (alloc_burst_i == grant_burst_i)) ?
            alloc_ar_i.addr[LineOffW-1] : rec_q[grant_burst_i].addr[LineOffW-1];
        if ((held_q[grant_burst_i] != '0) &&
            !(alloc_valid_i && (alloc_burst_i == grant_burst_i))) begin
          next_slot_q[last_slot_q[grant_burst_i]] <= alloc_slot;
          link_q[last_slot_q[grant_burst_i]]      <= 1'b1;
        end
      end

      // A slot freed in its fill cycle ends up empty
      for (int s = 0; s < RobEntries; s++) begin
        if (rret_hit && ret_slot_hot_q[s]) begin
          filled_q[s] <= 1'b1;
          poison_q[s] <= rret_poison;
        end
      end
      if (slot_free) begin
        filled_q[slot_q] <= 1'b0;
        free_q[slot_q]   <= 1'b1;
      end
    end
  end

  // An early start whose first line is already in the RAM reads it in the
  // load cycle, so the first beat leaves with the same latency as a bypass. A
  // first line that is being written in that cycle is taken from rret instead,
  // because the RAM cannot read a word in its write cycle.
  logic             pre_collide;
  logic             pre_held_q;
  logic [HalfW-1:0] pre_data_q;

  assign pre_slot = slot_first_q[rret_next_i.slot];
  assign pre_collide = early_load && (pre_slot != rret_next_i.slot) && rret_hit &&
                       (rret_i.tag.slot == pre_slot);
  assign pre_read = early_load && (pre_slot != rret_next_i.slot) && !pre_collide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q      <= 1'b0;
      pre_held_q <= 1'b0;
    end else begin
      pre_q      <= pre_read || pre_collide;
      pre_held_q <= pre_collide;
    end
  end

  // Beat payload is data and needs no reset
  always_ff @(posedge clk_i) begin
    if (pre_collide) begin
      pre_data_q <= rret_i.data[slot_upper_q[pre_slot]*HalfW+:HalfW];
    end
  end

  // ===========================================================================
  // Line storage
  // ===========================================================================

  logic                  read_lower;
  logic                  read_upper;
  logic [1:0][HalfW-1:0] ram_rdata;

  for (genvar h = 0; h < 2; h++) begin : g_half
    opd_ram_1r1w #(
        .Width(HalfW),
        .Depth(RobEntries)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (rret_hit),
        .waddr_i(rret_i.tag.slot[SlotAddrW-1:0]),
        .wdata_i(rret_i.data[h*HalfW+:HalfW]),
        .re_i   (((h == 0) ? read_lower : read_upper) || pre_read),
        .raddr_i(pre_read ? pre_slot[SlotAddrW-1:0] : slot_q[SlotAddrW-1:0]),
        .rdata_o(ram_rdata[h])
    );
  end

  // ===========================================================================
  // Beat sequencer
  // ===========================================================================

  logic [  PageW-1:0] addr;
  logic [AxiLenW-1:0] left;
  logic [  PageW-1:0] next_addr;
  logic [  PageW-1:0] after_addr;
  logic               next_new_line;
  logic               after_new_line;
  logic               first_line_end;
  logic               second_line_end;
  logic               slot_filled;

  assign addr = started_q ? addr_q : cur_rec_q.addr;
  assign left = started_q ? left_q : cur_rec_q.len;

  opd_axi_beat_step u_step_first (
      .addr_i     (addr),
      .size_i     (cur_rec_q.size),
      .burst_i    (cur_rec_q.burst),
      .wrap_mask_i(PageW'(cur_rec_q.wrap_mask)),
      .next_o     (next_addr),
      .new_line_o (next_new_line)
  );

  // The second beat of a bypass is computed beside the first, not after it, and
  // its line change is taken against the first beat below
  // verilator lint_off PINCONNECTEMPTY
  opd_axi_beat_step #(
      .Stride(2)
  ) u_step_second (
      .addr_i     (addr),
      .size_i     (cur_rec_q.size),
      .burst_i    (cur_rec_q.burst),
      .wrap_mask_i(PageW'(cur_rec_q.wrap_mask)),
      .next_o     (after_addr),
      .new_line_o ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign after_new_line  = (after_addr[PageW-1:LineOffW] != next_addr[PageW-1:LineOffW]);
  assign first_line_end  = (left == '0) || next_new_line;
  assign second_line_end = (left == AxiLenW'(1)) || after_new_line;
  assign slot_filled     = filled_q[slot_q];

  // ===========================================================================
  // Output stage occupancy
  // ===========================================================================

  logic       land_valid;
  logic [1:0] kept;
  logic [1:0] settled;

  assign settled = kept + 2'(land_valid);

  // ===========================================================================
  // Beat issue
  // ===========================================================================

  // A RAM beat lands one cycle after its read, so it needs a free place then
  logic       issue_ok;
  logic       issue_ram;
  logic       direct;
  logic       issue_zero;
  logic       bypass;
  logic       bypass_two;
  logic [1:0] advance;

  assign issue_ok = cur_valid_q && !preempt && (settled <= 2'd1);
  assign direct = pre_q && cur_valid_q && !preempt && !cur_rec_q.decerr && slot_ok_q &&
                  slot_filled && (kept <= 2'd1) && !land_valid;
  assign issue_ram = issue_ok && !cur_rec_q.decerr && slot_ok_q && slot_filled && !direct;
  assign issue_zero = issue_ok && cur_rec_q.decerr;

  // Bypass the RAM when the awaited line arrives and nothing is ahead of it
  assign bypass     = cur_valid_q && !preempt && !cur_rec_q.decerr && slot_ok_q && !slot_filled && rret_hit &&
                      (rret_i.tag.slot == slot_q) && !land_valid && (kept == 2'd0);
  assign bypass_two = bypass && !first_line_end;

  assign read_lower = issue_ram && !addr[LineOffW-1];
  assign read_upper = issue_ram && addr[LineOffW-1];

  always_comb begin
    advance    = 2'd0;
    burst_done = 1'b0;
    slot_free  = 1'b0;
    if (issue_ram || issue_zero || direct || (bypass && !bypass_two)) begin
      advance    = 2'd1;
      burst_done = (left == '0);
      slot_free  = first_line_end && !cur_rec_q.decerr;
    end else if (bypass_two) begin
      advance    = 2'd2;
      burst_done = (left == AxiLenW'(1));
      slot_free  = second_line_end;
    end
  end

  // Current burst and slot. At a line end the slot follows its chain, or the
  // grant of the next line when the burst has no further slot yet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q       <= '0;
      cur_hot_q   <= Bursts'(1);
      cur_tid_q   <= '0;
      cur_rec_q   <= '0;
      slot_q      <= '0;
      slot_ok_q   <= 1'b0;
      started_q   <= 1'b0;
      addr_q      <= '0;
      left_q      <= '0;
      line_open_q <= 1'b0;
    end else begin
      if (advance != 2'd0) begin
        started_q   <= !burst_done;
        addr_q      <= (advance == 2'd2) ? after_addr : next_addr;
        left_q      <= left - AxiLenW'(advance);
        // A DECERR burst holds no slot, but its line ends still bound an interleave
        line_open_q <= !burst_done && !((advance == 2'd2) ? second_line_end : first_line_end);
      end

      if (preempt) begin
        started_q <= 1'b0;
      end

      if (load) begin
        cur_valid_q <= 1'b1;
        cur_q       <= load_burst;
        cur_hot_q   <= Bursts'(1) << load_burst;
        cur_tid_q   <= load_tid;
        cur_rec_q   <= rec_q[load_burst];
        slot_q      <= first_slot_q[load_burst];
        slot_ok_q   <= (held_q[load_burst] != '0);
      end else if (resume) begin
        cur_q     <= park_next[0].burst;
        cur_hot_q <= park_top_hot_q;
        cur_tid_q <= park_next[0].tid;
        cur_rec_q <= park_next[0].rec;
        slot_q    <= park_next[0].slot;
        slot_ok_q <= park_next[0].slot_ok;
        started_q <= park_next[0].started;
        addr_q    <= park_next[0].addr;
        left_q    <= park_next[0].left;
      end else if (burst_done) begin
        cur_valid_q <= 1'b0;
        slot_ok_q   <= 1'b0;
      end else if (slot_free) begin
        if (link_q[slot_q]) begin
          slot_q <= next_slot_q[slot_q];
        end else if (grant_i && (grant_burst_i == cur_q)) begin
          slot_q <= alloc_slot;
        end else begin
          slot_ok_q <= 1'b0;
        end
      end else if (cur_valid_q && !slot_ok_q && grant_i && (grant_burst_i == cur_q)) begin
        slot_q    <= alloc_slot;
        slot_ok_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Park stack
  // ===========================================================================

  // A push shifts every entry down and a pop shifts them up, so the resume
  // reads fixed registers. Every entry takes the late grant of its own burst.
  always_comb begin
    for (int p = 0; p < ParkDepth; p++) begin
      park_next[p] = park_q[p];
      if (park_valid_q[p] && !park_q[p].slot_ok && grant_i &&
          (grant_burst_i == park_q[p].burst)) begin
        park_next[p].slot    = alloc_slot;
        park_next[p].slot_ok = 1'b1;
      end
    end

    park_cur.burst   = cur_q;
    park_cur.tid     = cur_tid_q;
    park_cur.rec     = cur_rec_q;
    park_cur.slot    = (!slot_ok_q && grant_i && (grant_burst_i == cur_q)) ? alloc_slot : slot_q;
    park_cur.slot_ok = slot_ok_q || (grant_i && (grant_burst_i == cur_q));
    park_cur.started = started_q;
    park_cur.addr    = addr_q;
    park_cur.left    = left_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q         <= '0;
      park_valid_q   <= '0;
      park_top_hot_q <= '0;
      parked_ids_q   <= '0;
    end else if (preempt) begin
      park_q[0]       <= park_cur;
      park_valid_q[0] <= 1'b1;
      for (int p = 1; p < ParkDepth; p++) begin
        park_q[p]       <= park_next[p-1];
        park_valid_q[p] <= park_valid_q[p-1];
      end
      park_top_hot_q          <= cur_hot_q;
      parked_ids_q[cur_tid_q] <= 1'b1;
    end else if (resume) begin
      for (int p = 0; p < ParkDepth - 1; p++) begin
        park_q[p]       <= park_next[p+1];
        park_valid_q[p] <= park_valid_q[p+1];
      end
      park_valid_q[ParkDepth-1]   <= 1'b0;
      park_top_hot_q              <= Bursts'(1) << park_q[1].burst;
      parked_ids_q[park_q[0].tid] <= 1'b0;
    end else begin
      park_q <= park_next;
    end
  end

  // ===========================================================================
  // Landing stage and R output
  // ===========================================================================

  opd_rob_out u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .land_i       (issue_ram || issue_zero),
      .direct_i     (direct),
      .bypass_i     (bypass),
      .bypass_two_i (bypass_two),
      .id_i         (cur_rec_q.id),
      .decerr_i     (cur_rec_q.decerr),
      .poison_i     (poison_q[slot_q][addr[LineOffW-1]]),
      .upper_i      (addr[LineOffW-1]),
      .next_upper_i (next_addr[LineOffW-1]),
      .last_i       (left == '0),
      .second_last_i(left == AxiLenW'(1)),
      .ram_rdata_i  (ram_rdata),
      .pre_held_i   (pre_held_q),
      .pre_data_i   (pre_data_q),
      .rret_data_i  (rret_i.data),
      .rret_poison_i(rret_poison),
      .land_valid_o (land_valid),
      .kept_o       (kept),
      .r_o          (r_o),
      .r_valid_o    (r_valid_o),
      .r_ready_i    (r_ready_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [Bursts-1:0] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      if (burst_done) begin
        open_q[cur_q] <= 1'b0;
      end
      if (alloc_valid_i) begin
        open_q[alloc_burst_i] <= 1'b1;
      end
    end
  end

  // Slots
  a_alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_i |-> free_q[alloc_slot] && (free_cnt_q != '0) &&
               (open_q[grant_burst_i] || (alloc_valid_i && (alloc_burst_i == grant_burst_i))));

  a_slot_held_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) CountW'($countones(
      free_q
  )) == free_cnt_q);

  a_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_free |-> !free_q[slot_q] && (slot_burst_q[slot_q] == cur_q) && slot_ok_q);

  a_free_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_free |-> slot_filled || bypass);

  a_return_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rret_hit |-> !free_q[rret_i.tag.slot] && !filled_q[rret_i.tag.slot]);

  a_return_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_hit_q == (rret_i.valid && (rret_i.tag.dst == DstPort) &&
                  (rret_i.tag.port == PortW'(PortIdx))));

  a_return_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rret_hit |-> (ret_slot_hot_q == (RobEntries'(1) << rret_i.tag.slot)) &&
                 (ret_burst_q == slot_burst_q[rret_i.tag.slot]) &&
                 (ret_burst_hot_q == (Bursts'(1) << ret_burst_q)));

  // Bursts
  a_alloc_new_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !open_q[alloc_burst_i]);

  a_load_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load |-> open_q[load_burst] && id_valid_i[load_tid] &&
             ((r_head_i[load_tid] == load_burst) || (succ_first && (load_burst == succ))));

  a_load_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load |-> complete[load_burst] || (held_q[load_burst] >= CountW'(StartLines)) ||
             (id_urgent_i[load_tid] && !empty_q[load_burst]) ||
             (early_ok && (load_burst == early_burst)));

  // Only an urgent burst starts short of its lines and of the threshold
  a_normal_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load && !id_urgent_i[load_tid] |->
      split_done_i[load_burst] || (held_q[load_burst] >= CountW'(StartLines)));

  // An urgent head burst whose slots are all filled takes an idle R when no
  // slot is free, whatever the other bursts of the port hold
  for (genvar e = 0; e < PortIds; e++) begin : g_urgent_start_chk
    a_urgent_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cur_valid_q && id_valid_i[e] && id_urgent_i[e] && !empty_q[r_head_i[e]] &&
      (filled_cnt_q[r_head_i[e]] == held_q[r_head_i[e]]) && (free_cnt_q == '0) |->
        ##[1:2] cur_valid_q);
  end

  // No burst lost: a finished burst gives back every slot it held
  a_done_no_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_done |-> held_q[cur_q] == CountW'(!cur_rec_q.decerr));

  // With R idle and no burst able to start, a split cursor must still get a
  // slot. Only the two cursors hold unsplit bursts, and a normal line needs
  // more free slots than the urgent reserve.
  logic [CountW-1:0] short_held;
  logic [CountW-1:0] short_bursts;
  logic              start_any;

  always_comb begin
    short_held   = '0;
    short_bursts = '0;
    start_any    = 1'b0;
    for (int b = 0; b < Bursts; b++) begin
      if (held_q[b] != '0) begin
        if (start_ok[b]) begin
          start_any = 1'b1;
        end else begin
          short_held   = short_held + held_q[b];
          short_bursts = short_bursts + 1'b1;
        end
      end
    end
  end

  a_start_reachable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !cur_valid_q && !start_any && (short_held != '0) |->
      (free_cnt_q > CountW'(UrgentSlots)) ||
      ((free_cnt_q != '0) && (short_bursts >= CountW'(2))));

  // Normal lines stay within their share, but for the one line of a starved
  // normal burst on R
  a_normal_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    normal_held_q <= CountW'(NormalSlots + 1));

  a_normal_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) normal_held_q == CountW'($countones(
      slot_normal_q & ~free_q
  )));

  // Parked bursts seen from R alone, with the bursts parked below each one
  // and the place at which it left R
  logic [ Bursts-1:0]              seen_parked_q;
  logic [ Bursts-1:0]              seen_below_q  [Bursts];
  logic [ Bursts-1:0][  PageW-1:0] seen_addr_q;
  logic [ Bursts-1:0][AxiLenW-1:0] seen_left_q;
  logic                            resumed_q;
  logic [PortIds-1:0]              stack_ids;
  logic                            stack_repeat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_parked_q <= '0;
      seen_below_q  <= '{default: '0};
      seen_addr_q   <= '0;
      seen_left_q   <= '0;
      resumed_q     <= 1'b0;
    end else begin
      if (load && cur_valid_q && !burst_done) begin
        seen_parked_q[cur_q] <= 1'b1;
        seen_below_q[cur_q]  <= seen_parked_q;
        seen_addr_q[cur_q]   <= addr;
        seen_left_q[cur_q]   <= left;
      end
      if (resume) begin
        seen_parked_q[park_q[0].burst] <= 1'b0;
      end
      resumed_q <= resume;
    end
  end

  always_comb begin
    stack_ids    = '0;
    stack_repeat = 1'b0;
    for (int p = 0; p < ParkDepth; p++) begin
      if (park_valid_q[p]) begin
        stack_repeat |= stack_ids[park_q[p].tid];
        stack_ids[park_q[p].tid] = 1'b1;
      end
    end
  end

  // Beats of a burst are contiguous, and a parked burst goes on where it left
  a_burst_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cur_valid_q && !burst_done && !preempt |=> cur_valid_q && $stable(
      cur_q
  ));

  a_resume_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resumed_q |-> cur_valid_q && (addr == seen_addr_q[cur_q]) && (left == seen_left_q[cur_q]));

  // Only urgent bursts pass, and an urgent burst passes another urgent or lent
  // burst only when it can send in full and entered first or the burst it
  // passes cannot send in full
  a_preempt_normal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    preempt |-> !line_open_q && pick_urgent_q &&
                (!id_urgent_i[cur_tid_q] ||
                 (!pick_short_q && (older_q[cur_q][r_head_i[pick_tid_q]] || cur_short))));

  // A burst goes ahead of the top parked burst by the same rule
  a_parked_by_urgent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    park_valid_q[0] && load && !preempt |-> pick_urgent_q &&
      (!id_urgent_i[park_q[0].tid] ||
       (!pick_short_q && (older_q[park_q[0].burst][r_head_i[pick_tid_q]] ||
                          !full_ok_q[park_q[0].burst]))));

  // The stack fills from entry 0 and never waits on an idle R
  a_park_resumes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (park_valid_q != '0) |-> cur_valid_q && park_valid_q[0] &&
      ((park_valid_q & (park_valid_q + 1'b1)) == '0) &&
      (park_top_hot_q == (Bursts'(1) << park_q[0].burst)));

  // A burst that waits for the grant of its next slot holds no slot, so a
  // grant to a parked burst is never lost
  a_slot_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cur_valid_q && !slot_ok_q |-> empty_q[cur_q]);

  for (genvar p = 0; p < ParkDepth; p++) begin : g_park_chk
    a_park_slot_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      park_valid_q[p] && !park_q[p].slot_ok |-> empty_q[park_q[p].burst]);
  end

  // The burst on R, the parked bursts and the pick have distinct IDs, so a
  // push always finds a free entry
  a_park_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) preempt |-> !park_valid_q[ParkDepth-1]);

  // Parked IDs are distinct and differ from the ID on R
  a_park_ids :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (parked_ids_q == stack_ids) && !stack_repeat && !(cur_valid_q && parked_ids_q[cur_tid_q]));

  // While bursts are parked, R goes only to an urgent pick or to the burst
  // parked last
  a_park_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (seen_parked_q != '0) && (load || resume) |->
      (load && pick_urgent_q && !seen_parked_q[load_burst]) ||
      (resume && seen_parked_q[park_q[0].burst] &&
       ((seen_parked_q & ~seen_below_q[park_q[0].burst]) == (Bursts'(1) << park_q[0].burst))));

  logic [RobIdxW-1:0] pre_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_slot_q <= '0;
    end else begin
      pre_slot_q <= pre_slot;
    end
  end

  a_pre_read_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pre_q |-> cur_valid_q && (slot_q == pre_slot_q) && filled_q[slot_q]);

  a_direct_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) direct |-> !bypass && !land_valid);

  a_bypass_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass |-> !issue_ram && !issue_zero);

  // Registered views of the burst on R
  a_cur_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_hot_q == (Bursts'(1) << cur_q));

  for (genvar b = 0; b < Bursts; b++) begin : g_empty_chk
    a_empty_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni) empty_q[b] == (held_q[b] == '0));
  end
`endif

endmodule
