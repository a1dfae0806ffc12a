// =============================================================================
// tb_bt_checker.sv : pairwise nCK timing checker over a command history
// =============================================================================

package tb_bt_pkg;
  import tb_dram_pkg::*;

  class tb_bt_checker;

    localparam longint Never = -(64'sd1 <<< 40);

    tb_dram_cfg_t cfg;
    int           wl;
    int           rl;
    int           window;
    int           long_window;
    tb_rule_e     rule;

    // Bank and bus commands with auto-precharge and PREA added as per-bank
    // PRE, and rank commands apart, because their rules reach much further.
    tb_cmd_t      hist[$];
    tb_cmd_t      rank_hist[$];

    bit           open  [2][16];
    int           row   [2][16];
    longint       open_t[2][16];
    bit           in_pd [2];
    bit           in_sr [2];

    local longint best;

    function new(tb_dram_cfg_t cfg);
      this.cfg = cfg;
      wl       = write_latency(cfg);
      rl       = read_latency(cfg);
      window      = 64;
      long_window = 64;
      foreach (open[r, b]) begin
        open[r][b]   = 0;
        row[r][b]    = 0;
        open_t[r][b] = Never;
      end
      in_pd = '{0, 0};
      in_sr = '{0, 0};
      begin
        int bank_rules[] = '{cfg.rc, cfg.faw, cfg.ras, cfg.rp, cfg.rcd, cfg.al + cfg.rtp,
                             wl + 4 + cfg.wr + 1, wl + 4 + cfg.wtr_l, wl + 4 + cfg.wtr_s, rl + 5,
                             cfg.rtw, cfg.rtr_rank, cfg.wtw_rank, cfg.wtr_rank, cfg.ccd_l,
                             cfg.ccd_s, cfg.rrd_l, cfg.rrd_s};
        int rank_rules[] = '{rfc(cfg), cfg.xs, cfg.xsdll, cfg.zqcs, cfg.zqoper, cfg.mod, cfg.mrd,
                             cfg.xp, cfg.cke, cfg.ckesr};
        foreach (bank_rules[k]) if (bank_rules[k] + 8 > window) window = bank_rules[k] + 8;
        foreach (rank_rules[k])
          if (rank_rules[k] + 8 > long_window) long_window = rank_rules[k] + 8;
      end
    endfunction

    // =========================================================================
    // State rules
    // =========================================================================

    function bit any_open(int r);
      for (int b = 0; b < 16; b++) if (open[r][b]) return 1;
      return 0;
    endfunction

    function bit legal(tb_cmd_t c);
      int b = 4 * c.bg + c.ba;
      if (in_sr[c.rank]) return c.kind == CmdSrx;
      if (in_pd[c.rank]) return c.kind == CmdPdx;
      case (c.kind)
        CmdAct:                                   return !open[c.rank][b];
        CmdRd, CmdRda, CmdWr, CmdWra:             return open[c.rank][b];
        CmdRef, CmdMrs, CmdZqcs, CmdZqcl:         return !any_open(c.rank);
        CmdSre:                                   return !any_open(c.rank);
        CmdPdx, CmdSrx:                           return 0;
        default:                                  return 1;
      endcase
    endfunction

    function string protocol(tb_cmd_t c);
      int b = 4 * c.bg + c.ba;
      if (in_sr[c.rank] && c.kind != CmdSrx) return "rank in self-refresh";
      if (in_pd[c.rank] && c.kind != CmdPdx) return "rank in power-down";
      case (c.kind)
        CmdAct:                             if (open[c.rank][b]) return "bank open";
        CmdRd, CmdRda, CmdWr, CmdWra:       if (!open[c.rank][b]) return "bank closed";
        CmdRef, CmdMrs, CmdZqcs, CmdZqcl, CmdSre: if (any_open(c.rank)) return "banks open";
        CmdPdx:                             if (!in_pd[c.rank]) return "not in power-down";
        CmdSrx:                             if (!in_sr[c.rank]) return "not in self-refresh";
        default: ;

      endcase
      return "";
    endfunction

    // =========================================================================
    // Timing rules
    // =========================================================================

    local function void need(longint t, tb_rule_e name);
      if (t > best) begin
        best = t;
        rule = name;
      end
    endfunction

    // The ACT that opened the current row of bank b, and CAS commands after it
    local function bit current_row(tb_cmd_t h, int b);
      return open[h.rank][b] && h.t >= open_t[h.rank][b];
    endfunction

    local function void pair(tb_cmd_t h, tb_cmd_t c);
      bit same_rank = h.rank == c.rank;
      bit same_bg   = same_rank && h.bg == c.bg;
      int hb        = 4 * h.bg + h.ba;
      bit to_bank   = same_rank && ((c.kind == CmdPre && h.bg == c.bg && h.ba == c.ba) ||
                                    c.kind == CmdPrea);

      if (!same_rank) begin
        if (is_read(h.kind) && is_read(c.kind)) need(h.t + cfg.rtr_rank, RuleRtrRank);
        if (is_read(h.kind) && is_write(c.kind)) need(h.t + cfg.rtw, RuleRtw);
        if (is_write(h.kind) && is_write(c.kind)) need(h.t + cfg.wtw_rank, RuleWtwRank);
        if (is_write(h.kind) && is_read(c.kind)) need(h.t + cfg.wtr_rank, RuleWtrRank);
        return;
      end

      // rank busy
      if (!(c.kind inside {CmdPde, CmdPdx, CmdSrx})) begin
        case (h.kind)
          CmdRef:  need(h.t + rfc(cfg), RuleRfc);
          CmdMrs:  need(h.t + (c.kind == CmdMrs ? cfg.mrd : cfg.mod),
                        c.kind == CmdMrs ? RuleMrd : RuleMod);
          CmdZqcs: need(h.t + cfg.zqcs, RuleZqcs);
          CmdZqcl: need(h.t + cfg.zqoper, RuleZqoper);
          CmdPdx:  need(h.t + cfg.xp, RuleXp);
          CmdSrx:  need(h.t + (is_read(c.kind) ? cfg.xsdll : cfg.xs),
                        is_read(c.kind) ? RuleXsdll : RuleXs);
          default: ;
        endcase
      end
      if (c.kind == CmdSre) begin
        if (is_read(h.kind)) need(h.t + rl + 5, RuleRdpden);
        if (is_write(h.kind)) need(h.t + wl + 4 + cfg.wr, RuleWrpden);
      end
      if (c.kind == CmdPde) begin
        case (h.kind)
          CmdMrs:  need(h.t + cfg.mod, RuleMrspden);
          CmdZqcs: need(h.t + cfg.zqcs, RuleZqcs);
          CmdZqcl: need(h.t + cfg.zqoper, RuleZqoper);
          CmdRd, CmdRda: need(h.t + rl + 5, RuleRdpden);
          CmdWr:   need(h.t + wl + 4 + cfg.wr, RuleWrpden);
          CmdWra:  need(h.t + wl + 4 + cfg.wr + 1, RuleWrapden);
          default: ;
        endcase
      end
      if ((c.kind inside {CmdPde, CmdSre}) && (h.kind inside {CmdPdx, CmdSrx}))
        need(h.t + cfg.cke, RuleCke);
      if ((c.kind inside {CmdPde, CmdSre}) && h.kind == CmdSrx) need(h.t + cfg.xs, RuleXs);
      if (c.kind == CmdPdx && h.kind == CmdPde) need(h.t + cfg.cke, RulePd);
      if (c.kind == CmdSrx && h.kind == CmdSre) need(h.t + cfg.ckesr, RuleCkesr);

      case (h.kind)
        CmdAct: begin
          if (c.kind == CmdAct) begin
            if (h.bg == c.bg && h.ba == c.ba) need(h.t + cfg.rc, RuleRc);
            else if (same_bg) need(h.t + cfg.rrd_l, RuleRrdL);
            else need(h.t + cfg.rrd_s, RuleRrdS);
          end
          if (is_cas(c.kind) && h.bg == c.bg && h.ba == c.ba && current_row(h, hb) &&
              h.t == open_t[h.rank][hb])
            need(h.t + cfg.rcd - cfg.al, RuleRcd);
          if (to_bank && current_row(h, hb) && h.t == open_t[h.rank][hb])
            need(h.t + cfg.ras, RuleRas);
        end

        CmdPre: begin
          if (c.kind == CmdAct && h.bg == c.bg && h.ba == c.ba) need(h.t + cfg.rp, RuleRp);
          if (c.kind inside {CmdRef, CmdMrs, CmdZqcs, CmdZqcl, CmdSre}) need(h.t + cfg.rp, RuleRp);
        end

        CmdRd, CmdRda: begin
          if (is_cas(c.kind)) need(h.t + (same_bg ? cfg.ccd_l : cfg.ccd_s),
                                   same_bg ? RuleCcdL : RuleCcdS);
          if (is_write(c.kind)) need(h.t + cfg.rtw, RuleRtw);
          if (to_bank && current_row(h, hb)) need(h.t + cfg.al + cfg.rtp, RuleRtp);
        end

        CmdWr, CmdWra: begin
          if (is_cas(c.kind)) need(h.t + (same_bg ? cfg.ccd_l : cfg.ccd_s),
                                   same_bg ? RuleCcdL : RuleCcdS);
          if (is_read(c.kind)) need(h.t + wl + 4 + (same_bg ? cfg.wtr_l : cfg.wtr_s),
                                    same_bg ? RuleWtrL : RuleWtrS);
          if (to_bank && current_row(h, hb)) need(h.t + wl + 4 + cfg.wr, RuleWr);
        end

        default: ;
      endcase
    endfunction

    // Earliest nCK at which c meets every rule against the history
    function longint earliest(tb_cmd_t c);
      int     acts = 0;
      best = Never;
      rule = RuleNone;
      foreach (hist[i]) pair(hist[i], c);
      foreach (rank_hist[i]) pair(rank_hist[i], c);
      if (c.kind == CmdAct) begin
        for (int i = hist.size() - 1; i >= 0; i--) begin
          if (hist[i].kind == CmdAct && hist[i].rank == c.rank) begin
            acts++;
            if (acts == 4) begin
              need(hist[i].t + cfg.faw, RuleFaw);
              break;
            end
          end
        end
      end
      return best;
    endfunction

    // =========================================================================
    // Update
    // =========================================================================

    local function void add_pre(int r, int b, longint t);
      tb_cmd_t pre;
      pre.kind = CmdPre;
      pre.rank = r;
      pre.bg   = b / 4;
      pre.ba   = b % 4;
      pre.t    = t;
      hist.push_back(pre);
    endfunction

    function void apply(tb_cmd_t c);
      int     b = 4 * c.bg + c.ba;
      longint done;

      while (hist.size() > 0 && hist[0].t < c.t - window) void'(hist.pop_front());
      while (rank_hist.size() > 0 && rank_hist[0].t < c.t - long_window)
        void'(rank_hist.pop_front());

      case (c.kind)
        CmdAct: begin
          hist.push_back(c);
          open[c.rank][b]   = 1;
          row[c.rank][b]    = c.row;
          open_t[c.rank][b] = c.t;
        end

        CmdRda, CmdWra: begin
          hist.push_back(c);
          if (c.kind == CmdRda) done = c.t + cfg.al + cfg.rtp;
          else done = c.t + wl + 4 + cfg.wr;
          if (open_t[c.rank][b] + cfg.ras > done) done = open_t[c.rank][b] + cfg.ras;
          foreach (hist[i]) begin
            tb_cmd_t h = hist[i];
            if (h.rank != c.rank || h.bg != c.bg || h.ba != c.ba || h.t < open_t[c.rank][b])
              continue;
            if (is_write(h.kind) && h.t + wl + 4 + cfg.wr > done) done = h.t + wl + 4 + cfg.wr;
            if (is_read(h.kind) && h.t + cfg.al + cfg.rtp > done) done = h.t + cfg.al + cfg.rtp;
          end
          open[c.rank][b] = 0;
          add_pre(c.rank, b, done);
        end

        // idle banks too, the last PRE sets the precharge period
        CmdPre: begin
          open[c.rank][b] = 0;
          add_pre(c.rank, b, c.t);
        end

        CmdPrea: begin
          for (int i = 0; i < 16; i++) begin
            open[c.rank][i] = 0;
            add_pre(c.rank, i, c.t);
          end
        end

        CmdSre: begin
          rank_hist.push_back(c);
          in_sr[c.rank] = 1;
        end

        CmdSrx: begin
          rank_hist.push_back(c);
          in_sr[c.rank] = 0;
        end

        CmdPde: begin
          rank_hist.push_back(c);
          in_pd[c.rank] = 1;
        end

        CmdPdx: begin
          rank_hist.push_back(c);
          in_pd[c.rank] = 0;
        end

        CmdRef, CmdMrs, CmdZqcs, CmdZqcl: rank_hist.push_back(c);

        default: hist.push_back(c);
      endcase
    endfunction

  endclass

endpackage
