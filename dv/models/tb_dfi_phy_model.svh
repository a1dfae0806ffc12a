// =============================================================================
// tb_dfi_phy_model.svh : DFI 1:4 PHY behaviour, one step per cycle
// =============================================================================

class tb_dfi_phy_model;

  typedef struct {
    longint cycle;
    longint t;
    int     rank;
    int     ticket;
    bit     write;
  } burst_t;

  typedef struct {
    tb_cmd_e kind;
    int      skip;
    longint  not_before;
  } corrupt_t;

  tb_dram_cfg_t  cfg;
  tb_dram_timing chan;
  tb_ddr4_rank   rank         [2];
  int            errors;
  int            train_cycles;
  int            phyupd_ack_limit;
  int            ctrlupd_ack_delay;
  int            ctrlupd_hold_min;
  int            ctrlupd_hold_max;
  int            phyupd_hold_min;
  int            phyupd_hold_max;
  int            lp_ack_delay;

  // outputs of the current cycle
  tb_dfi_out_t   out;

  burst_t        odt_window   [$];
  burst_t        wr_expect    [$];
  burst_t        rd_expect    [$];
  burst_t        rd_return    [$];
  corrupt_t      corrupt_queue[$];
  longint        corrupted_t  [$];

  // init and update handshakes
  bit            init_started;
  int            init_count;
  int            ctrlupd_count;
  int            ctrlupd_timer;
  bit            ctrlupd_done;
  bit            ctrlupd_forced;
  int            lp_count;
  bit            phyupd_on;
  int            phyupd_min_gap;
  int            phyupd_max_gap;
  int            phyupd_state;
  int            phyupd_timer;
  int            phyupd_count;
  bit            phyupd_single;
  logic [1:0]    cke_last;
  bit            cke_known;

  function new(tb_dram_cfg_t cfg);
    this.cfg = cfg;
    chan     = new(cfg);
    rank[0]  = new(0, cfg, chan);
    rank[1]  = new(1, cfg, chan);
    errors            = 0;
    train_cycles      = 50;
    phyupd_ack_limit  = 4096;
    ctrlupd_ack_delay = 2;
    ctrlupd_hold_min  = 4;
    ctrlupd_hold_max  = 16;
    phyupd_hold_min   = 4;
    phyupd_hold_max   = 16;
    ctrlupd_forced    = 0;
    lp_ack_delay      = 3;
    phyupd_on         = 0;
    phyupd_min_gap    = 200;
    phyupd_max_gap    = 2000;
    phyupd_count      = 0;
    reset();
    out.alert_n = 4'hf;
  endfunction

  function void set_cfg(tb_dram_cfg_t cfg);
    this.cfg = cfg;
    chan.set_cfg(cfg);
    rank[0].set_cfg(cfg);
    rank[1].set_cfg(cfg);
  endfunction

  function void fail(longint t, string text);
    errors++;
    $error("[%0d nCK] PHY: %s", t, text);
  endfunction

  function void reset();
    odt_window.delete();
    wr_expect.delete();
    rd_expect.delete();
    rd_return.delete();
    init_started          = 0;
    init_count            = 0;
    ctrlupd_count         = 0;
    ctrlupd_timer         = 0;
    ctrlupd_done          = 0;
    lp_count              = 0;
    phyupd_state          = 0;
    phyupd_timer          = 0;
    phyupd_single         = 0;
    cke_known             = 0;
    out.init_complete     = 1'b0;
    out.ctrlupd_ack       = 1'b0;
    out.phyupd_req        = 1'b0;
    out.phyupd_type       = 2'd0;
    out.lp_ctrl_ack       = 1'b0;
    out.rddata_valid      = 4'h0;
    out.rddata            = '0;
    out.rddata_dbi_n      = '1;
  endfunction

  function int error_count();
    return errors + rank[0].errors + rank[1].errors;
  endfunction

  function void corrupt_parity_next(tb_cmd_e kind, int skip, longint not_before = 0);
    corrupt_t entry;
    entry.kind       = kind;
    entry.skip       = skip;
    entry.not_before = not_before;
    corrupt_queue.push_back(entry);
  endfunction

  // ===========================================================================
  // Data transfers
  // ===========================================================================

  function bit bus_busy();
    return wr_expect.size() > 0 || rd_expect.size() > 0 || rd_return.size() > 0;
  endfunction

  // From the rise of dfi_ctrlupd_req or dfi_phyupd_ack to its fall
  function bit update_open(tb_dfi_in_t in);
    return in.ctrlupd_req || in.phyupd_ack || out.ctrlupd_ack;
  endfunction

  // CKE of both ranks against the phase before, so a change in the first
  // cycle of an update counts
  local function void check_update_cke(tb_dfi_in_t in, longint c);
    logic [1:0] previous = cke_last;
    bit         watched  = update_open(in);
    for (int p = 0; p < 4; p++) begin
      if (watched && cke_known && in.cke[p] != previous) begin
        fail(4 * c + p,
             $sformatf("CKE %02b to %02b during a DFI update (ctrlupd_req %b, phyupd_ack %b)",
                       previous, in.cke[p], in.ctrlupd_req, in.phyupd_ack));
        watched = 0;
      end
      previous = in.cke[p];
    end
    cke_last  = previous;
    cke_known = 1;
  endfunction

  local function void take_write_data(tb_dfi_in_t in, longint c);
    bit          due = wr_expect.size() > 0 && wr_expect[0].cycle == c;
    burst_t      burst;
    tb_line_t    line;
    logic [8:0]  dbi_n;
    logic [8:0]  expect_dbi_n;
    logic [71:0] coded;

    if (in.wrdata_en == 4'h0) begin
      if (due) begin
        fail(4 * c, $sformatf("no dfi_wrdata_en for the WR at nCK %0d", wr_expect[0].t));
        burst = wr_expect.pop_front();
        rank[burst.rank].write_data(burst.ticket, '0);
      end
      return;
    end
    if (in.wrdata_en != 4'hf) fail(4 * c, "dfi_wrdata_en not on all four phases");
    if (!due) begin
      fail(4 * c, "dfi_wrdata_en without a write due");
      return;
    end

    burst = wr_expect.pop_front();
    for (int b = 0; b < 8; b++) begin
      coded = in.wrdata[b/2][72*(b%2)+:72];
      dbi_n = in.wrdata_dbi_n[b/2][9*(b%2)+:9];
      if (rank[burst.rank].wr_dbi_on()) begin
        line[b] = dbi_decode(coded, dbi_n);
        dbi_encode(line[b], coded, expect_dbi_n);
        if (dbi_n != expect_dbi_n)
          fail(4 * c, $sformatf("write DBI_n 0x%03h of beat %0d breaks the DBI rule, expected 0x%03h",
                                dbi_n, b, expect_dbi_n));
      end else begin
        line[b] = coded;
      end
    end
    rank[burst.rank].write_data(burst.ticket, line);
  endfunction

  local function void take_read_enable(tb_dfi_in_t in, longint c);
    bit     due = rd_expect.size() > 0 && rd_expect[0].cycle == c;
    burst_t burst;

    if (in.rddata_en == 4'h0) begin
      if (due) begin
        fail(4 * c, $sformatf("no dfi_rddata_en for the RD at nCK %0d", rd_expect[0].t));
        void'(rd_expect.pop_front());
      end
      return;
    end
    if (in.rddata_en != 4'hf) fail(4 * c, "dfi_rddata_en not on all four phases");
    if (!due) begin
      fail(4 * c, "dfi_rddata_en without a read due");
      return;
    end
    burst       = rd_expect.pop_front();
    burst.cycle = c + cfg.phy_rdlat;
    rd_return.push_back(burst);
  endfunction

  // Read burst driven in cycle c + 1
  local function void drive_read_data(longint c);
    burst_t      burst;
    tb_line_t    line;
    bit          executed;
    logic [71:0] coded;
    logic [8:0]  dbi_n;

    out.rddata_valid = 4'h0;
    out.rddata       = '0;
    out.rddata_dbi_n = '1;
    if (rd_return.size() == 0 || rd_return[0].cycle != c + 1) return;

    burst = rd_return.pop_front();
    line  = rank[burst.rank].read_data(burst.ticket, executed);
    out.rddata_valid = 4'hf;
    for (int b = 0; b < 8; b++) begin
      if (rank[burst.rank].rd_dbi_on()) begin
        dbi_encode(line[b], coded, dbi_n);
      end else begin
        coded = line[b];
        dbi_n = '1;
      end
      out.rddata[b/2][72*(b%2)+:72]     = coded;
      out.rddata_dbi_n[b/2][9*(b%2)+:9] = dbi_n;
    end
  endfunction

  // ===========================================================================
  // Commands
  // ===========================================================================

  local function bit corrupt_match(tb_cmd_e kind, longint t);
    if (corrupt_queue.size() == 0) return 0;
    if (t < corrupt_queue[0].not_before) return 0;
    if (corrupt_queue[0].kind != CmdAny && corrupt_queue[0].kind != kind) return 0;
    if (corrupt_queue[0].skip > 0) begin
      corrupt_queue[0].skip--;
      return 0;
    end
    void'(corrupt_queue.pop_front());
    return 1;
  endfunction

  // Enable latencies keep the PHY delay of the configuration and follow the
  // latencies that the rank takes from its MR5
  local function int write_enable_latency(int r);
    return chan.wl_of(r) - (write_latency(cfg) - cfg.phy_wrlat);
  endfunction

  local function int read_enable_latency(int r);
    return chan.rl_of(r) - (read_latency(cfg) - cfg.rddata_en);
  endfunction

  // ODT of a rank is high for 6 nCK from a CAS whose ODT mask selects it
  local function void check_odt(tb_dfi_in_t in, longint t, int p);
    logic [1:0] expect_odt = '0;
    while (odt_window.size() > 0 && odt_window[0].t + 6 <= t) void'(odt_window.pop_front());
    foreach (odt_window[i]) begin
      int mask;
      if (odt_window[i].write) mask = (odt_window[i].rank == 0) ? cfg.odt_wr0 : cfg.odt_wr1;
      else mask = (odt_window[i].rank == 0) ? cfg.odt_rd0 : cfg.odt_rd1;
      expect_odt |= 2'(mask);
    end
    if (!out.init_complete) return;
    if (in.odt[p] != expect_odt)
      fail(t, $sformatf("dfi_odt %02b, expected %02b", in.odt[p], expect_odt));
  endfunction

  local function void take_command(tb_dfi_in_t in, longint c, int p);
    longint  t = 4 * c + p;
    bit      cs[2];
    bit      any_cs;
    tb_cmd_e kind;
    tb_cmd_e match_kind;
    logic    parity;
    int      ticket;
    int      first_rank;
    burst_t  burst;

    cs[0]      = !in.cs_n[p][0];
    cs[1]      = !in.cs_n[p][1];
    any_cs     = cs[0] || cs[1];
    kind       = any_cs ? decode_cmd(in.act_n[p], in.address[p]) : CmdDes;
    parity     = in.parity_in[p];
    first_rank = cs[0] ? 0 : 1;

    if (!any_cs && parity) fail(t, "parity bit set on a deselected phase");
    if (any_cs && !out.init_complete) fail(t, "command before dfi_init_complete");
    if (cs[1] && cfg.two_ranks == 0) fail(t, "CS_n of rank 1 low with one rank configured");
    if (cs[0] && cs[1] && (kind == CmdAct || is_cas(kind))) fail(t, "ACT or CAS to both ranks");
    if (any_cs && update_open(in))
      fail(t, $sformatf("%s during a DFI update (dfi_ctrlupd_req %b, dfi_phyupd_ack %b)",
                        cmd_name(kind), in.ctrlupd_req, in.phyupd_ack));
    if (any_cs && is_cas(kind) && !in.address[p][12]) fail(t, "CAS with A12 low (BC4)");

    // parity corruption requested by the test
    match_kind = kind;
    if (kind == CmdRef && rank[first_rank].prev_cke && !in.cke[p][first_rank]) match_kind = CmdSre;
    if (any_cs && corrupt_match(match_kind, t)) begin
      parity = !parity;
      corrupted_t.push_back(t);
      $display("[%0d nCK] PHY: parity of %s corrupted", t, cmd_name(match_kind));
    end

    for (int r = 0; r < 2; r++) begin
      if (r == 1 && cfg.two_ranks == 0) continue;
      ticket = rank[r].clock(t, in.reset_n[p], in.cke[p][r], cs[r], in.act_n[p], in.address[p],
                             in.bg[p], in.ba[p], parity);
      if (!(cs[r] && is_cas(kind) && r == first_rank)) continue;
      burst.t      = t;
      burst.rank   = r;
      burst.ticket = ticket;
      burst.write  = is_write(kind);
      odt_window.push_back(burst);
      if (is_write(kind)) begin
        if ((t + write_enable_latency(r)) % 4 != 0)
          fail(t, "write data of this WR would not start on phase 0");
        burst.cycle = (t + write_enable_latency(r)) / 4;
        wr_expect.push_back(burst);
      end else begin
        if ((t + read_enable_latency(r)) % 4 != 0)
          fail(t, "read enable of this RD would not start on phase 0");
        burst.cycle = (t + read_enable_latency(r)) / 4;
        rd_expect.push_back(burst);
      end
    end

    check_odt(in, t, p);
  endfunction

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  local function void handshakes(tb_dfi_in_t in, longint c);
    // DFI init
    if (in.init_start) init_started = 1;
    if (init_started && !out.init_complete) begin
      init_count++;
      if (init_count >= train_cycles) out.init_complete = 1'b1;
    end

    // controller update, acknowledged for the hold range. A test that forces
    // the acknowledge answers the request itself, so the model stays out.
    if (ctrlupd_forced) begin
      out.ctrlupd_ack = 1'b0;
      ctrlupd_count   = 0;
      ctrlupd_done    = in.ctrlupd_req;
    end else if (out.ctrlupd_ack) begin
      if (!in.ctrlupd_req) fail(4 * c, "dfi_ctrlupd_req fell while dfi_ctrlupd_ack was high");
      ctrlupd_timer--;
      if (ctrlupd_timer == 0 || !in.ctrlupd_req) begin
        out.ctrlupd_ack = 1'b0;
        ctrlupd_done    = 1;
      end
    end else if (in.ctrlupd_req && !ctrlupd_done) begin
      ctrlupd_count++;
      if (ctrlupd_count >= ctrlupd_ack_delay) begin
        if (bus_busy()) fail(4 * c, "dfi_ctrlupd_req with data transfers outstanding");
        out.ctrlupd_ack = 1'b1;
        ctrlupd_timer   = $urandom_range(ctrlupd_hold_max, ctrlupd_hold_min);
      end
    end else if (!in.ctrlupd_req) begin
      ctrlupd_count = 0;
      ctrlupd_done  = 0;
    end

    // low power
    if (in.lp_ctrl_req) begin
      lp_count++;
      if (lp_count >= lp_ack_delay) out.lp_ctrl_ack = 1'b1;
    end else begin
      lp_count        = 0;
      out.lp_ctrl_ack = 1'b0;
    end

    // PHY update: 0 gap, 1 waiting for ack, 2 update, 3 waiting for ack low
    if (in.phyupd_ack && !out.phyupd_req && phyupd_state != 3)
      fail(4 * c, "dfi_phyupd_ack without a request");
    case (phyupd_state)
      0: begin
        if (phyupd_single && out.init_complete) begin
          out.phyupd_req  = 1'b1;
          out.phyupd_type = 2'($urandom_range(3, 0));
          phyupd_state    = 1;
          phyupd_timer    = 0;
          phyupd_single   = 0;
        end else if (phyupd_on && out.init_complete) begin
          if (phyupd_timer == 0) begin
            phyupd_timer = $urandom_range(phyupd_max_gap, phyupd_min_gap);
          end else if (phyupd_timer == 1) begin
            out.phyupd_req  = 1'b1;
            out.phyupd_type = 2'($urandom_range(3, 0));
            phyupd_state    = 1;
            phyupd_timer    = 0;
          end else begin
            phyupd_timer--;
          end
        end
      end
      1: begin
        phyupd_timer++;
        if (in.phyupd_ack) begin
          if (bus_busy()) fail(4 * c, "dfi_phyupd_ack with data transfers outstanding");
          phyupd_state = 2;
          phyupd_timer = $urandom_range(phyupd_hold_max, phyupd_hold_min);
          phyupd_count++;
        end else if (phyupd_timer > phyupd_ack_limit) begin
          fail(4 * c, $sformatf("dfi_phyupd_req not acknowledged within %0d cycles",
                                phyupd_ack_limit));
          out.phyupd_req = 1'b0;
          phyupd_state   = 3;
        end
      end
      2: begin
        if (!in.phyupd_ack) fail(4 * c, "dfi_phyupd_ack fell while dfi_phyupd_req was high");
        phyupd_timer--;
        if (phyupd_timer == 0 || !in.phyupd_ack) begin
          out.phyupd_req = 1'b0;
          phyupd_state   = 3;
        end
      end
      default: begin
        if (!in.phyupd_ack) begin
          phyupd_state = 0;
          phyupd_timer = 0;
        end
      end
    endcase
  endfunction

  // ===========================================================================
  // Cycle step
  // ===========================================================================

  // Takes the DFI outputs of cycle c and sets out for cycle c + 1
  function void step(tb_dfi_in_t in, longint c);
    // The controller outputs are not checked in reset, because they are
    // random until the first clock edge applies the reset. The devices see
    // RESET_n low meanwhile.
    if (!in.rst_n) begin
      reset();
      for (int p = 0; p < 4; p++) begin
        for (int r = 0; r < 2; r++) begin
          void'(rank[r].clock(4 * c + p, 1'b0, 1'b0, 1'b0, 1'b1, '0, '0, '0, 1'b0));
        end
      end
    end else begin
      if (update_open(in) && (in.wrdata_en != 0 || in.rddata_en != 0))
        fail(4 * c, "data enable during a DFI update");
      check_update_cke(in, c);
      take_write_data(in, c);
      take_read_enable(in, c);
      for (int p = 0; p < 4; p++) take_command(in, c, p);
      drive_read_data(c);
      handshakes(in, c);
    end
    for (int p = 0; p < 4; p++) begin
      longint t = 4 * (c + 1) + p;
      out.alert_n[p] = rank[0].alert_n(t) & ((cfg.two_ranks != 0) ? rank[1].alert_n(t) : 1'b1);
    end
  endfunction

endclass
