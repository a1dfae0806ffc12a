// =============================================================================
// tb_axi_txn.svh : AXI burst with its stimulus and results
// =============================================================================

typedef enum int {
  BurstFixed = 0,
  BurstIncr  = 1,
  BurstWrap  = 2
} tb_burst_e;

// Beats of a burst that fall into one line without a break
typedef struct {
  bit [29:0] line;
  int        first;
  int        last;
  bit [63:0] strb;
} tb_segment_t;

typedef class tb_axi_txn;

class tb_version;
  bit          [511:0] data;
  bit          [  7:0] ue;
  longint              aw_cycle;
  longint              b_cycle;
  int                  port;
  int unsigned         uid;
  longint              wr_cycle = -1;
  tb_axi_txn           txn;
endclass

class tb_axi_txn;
  static int unsigned         next_uid;

  int unsigned                uid;
  int                         port;
  bit                         write;
  bit                 [  7:0] id;
  bit                 [ 35:0] addr;
  int                         len;
  bit                 [  2:0] size;
  tb_burst_e                  burst;
  bit                         lock;
  bit                 [  3:0] qos;

  bit                 [255:0] wdata      [$];
  bit                 [ 31:0] wstrb      [$];

  bit                 [255:0] rdata      [$];
  bit                 [  1:0] rresp      [$];
  bit                         ruser      [$];
  longint                     rcycle     [$];
  bit                 [  1:0] bresp;

  // cycle stamps, -1 until the event
  longint                     t_submit        = -1;
  longint                     t_addr          = -1;
  longint                     t_wlast         = -1;
  longint                     t_done          = -1;
  longint                     t_prev          = -1;
  longint                     t_entry         = -1;
  longint                     t_lent          = -1;
  int                         aw_hold;
  longint                     stall_mark;
  longint                     stall_done;
  longint                     stall_prev;
  longint                     ref_mark;
  longint                     ref_marks       [2];
  int                         ref_running;
  bit                         old_ranks       [2];

  // Terms of the read bounds, in R beats
  int                         beats_old;
  int                         beats_urgent;
  int                         beats_normal;
  int                         beats_r_line;
  int                         beats_r_burst;

  // Older urgent and lent read lines of the channel ahead of an urgent read,
  // and the queued writes of their lines among them
  int                         lines_urgent;
  int                         writes_urgent;

  // Newest version of each line that the read may have returned
  int                         line_newest     [bit [29:0]];

  // Lines of the other requests of the channel open at the entry, and L_N
  int                         lines_open;
  int                         lines_normal;

  // Completion bound the model applied, from entry, -1 until checked
  longint                     bound           = -1;

  bit                         decerr;
  bit                         urgent;
  bit                         check_data      = 1'b1;
  bit                         dropped;
  bit                         done;

  tb_segment_t                segments   [$];
  tb_version                  versions   [$];

  function new();
    uid = next_uid++;
  endfunction

  function bit [35:0] beat_addr(int beat);
    longint unsigned nb;
    longint unsigned aligned;
    longint unsigned wrap_size;
    longint unsigned lower;
    nb      = 64'd1 << size;
    aligned = (longint'(addr) / nb) * nb;
    case (burst)
      BurstFixed: return addr;
      BurstWrap: begin
        wrap_size = nb * len;
        lower     = (longint'(addr) / wrap_size) * wrap_size;
        return 36'(lower + ((longint'(addr) - lower + beat * nb) % wrap_size));
      end
      default:    return (beat == 0) ? addr : 36'(aligned + beat * nb);
    endcase
  endfunction

  // Byte lanes a beat may drive on the 32-byte bus
  function bit [31:0] lane_mask(int beat);
    bit [35:0] at;
    int        lo;
    int        hi;
    bit [31:0] mask;
    at   = beat_addr(beat);
    lo   = int'(at[4:0]);
    hi   = int'(at[4:0] & ~((1 << size) - 1)) + (1 << size) - 1;
    mask = '0;
    for (int lane = lo; lane <= hi; lane++) mask[lane] = 1'b1;
    return mask;
  endfunction

  function int lines();
    return segments.size();
  endfunction

  function bit starts_line(int beat);
    foreach (segments[s]) if (segments[s].first == beat) return 1'b1;
    return 1'b0;
  endfunction

  function int line_beats();
    int most;
    most = 0;
    foreach (segments[s])
    if (segments[s].last - segments[s].first + 1 > most)
      most = segments[s].last - segments[s].first + 1;
    return most;
  endfunction

  function void build_segments();
    tb_segment_t        segment;
    bit          [35:0] at;
    bit          [31:0] strobe;
    int                 index;
    segments.delete();
    for (int beat = 0; beat < len; beat++) begin
      at     = beat_addr(beat);
      strobe = write ? (wstrb[beat] & lane_mask(beat)) : lane_mask(beat);
      if (segments.size() == 0 || burst == BurstFixed ||
          segments[segments.size()-1].line != at[35:6] ||
          segments[segments.size()-1].last != beat - 1) begin
        segment.line  = at[35:6];
        segment.first = beat;
        segment.last  = beat;
        segment.strb  = '0;
        segments.push_back(segment);
      end
      index                = segments.size() - 1;
      segments[index].last = beat;
      if (at[5]) segments[index].strb[63:32] |= strobe;
      else segments[index].strb[31:0] |= strobe;
    end
  endfunction

  function string text();
    return $sformatf(
        "%s #%0d port %0d id %0h addr %h len %0d size %0d %s qos %0d",
        write ? "write" : "read",
        uid,
        port,
        id,
        addr,
        len,
        size,
        burst.name(),
        qos
    );
  endfunction
endclass
