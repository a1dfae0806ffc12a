// =============================================================================
// tb_dfi_monitor.sv : DFI command log and data-bus occupancy
// =============================================================================

module tb_dfi_monitor
  import tb_dram_pkg::*;
  import tb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [3:0][17:0] dfi_address,
    input logic [3:0][ 1:0] dfi_bg,
    input logic [3:0][ 1:0] dfi_ba,
    input logic [3:0]       dfi_act_n,
    input logic [3:0][ 1:0] dfi_cs_n,
    input logic [3:0][ 1:0] dfi_cke,
    input logic [3:0]       dfi_wrdata_en,
    input logic [3:0]       dfi_rddata_en,
    input logic [3:0]       dfi_rddata_valid,
    input logic             dfi_ctrlupd_req,
    input logic             dfi_phyupd_ack
);

  typedef struct {
    longint  cycle;
    int      phase;
    tb_cmd_t cmd;
  } tb_dfi_cmd_t;

  // ===========================================================================
  // Results read by the tests
  // ===========================================================================

  bit          log_on;
  tb_dfi_cmd_t log_cmds        [          $];
  longint      log_rd_valid    [          $];

  longint      counts          [NumCmdKinds];
  longint      data_first = -1;
  longint      data_last = -1;
  longint      data_cycles;
  longint      cas_last_t      [          2] [4];
  longint      ccd_same_bg_min;

  function automatic void clear();
    log_cmds.delete();
    log_rd_valid.delete();
    foreach (counts[k]) counts[k] = 0;
    data_first      = -1;
    data_last       = -1;
    data_cycles     = 0;
    ccd_same_bg_min = 64'd1 << 40;
    foreach (cas_last_t[r, g]) cas_last_t[r][g] = -(64'd1 << 40);
  endfunction

  // ===========================================================================
  // Row use and CAS gaps, counted from reset or clear_use
  // ===========================================================================

  // Set by the testbench while an accepted read or write is open on AXI
  bit                work_open;

  bit                row_open            [2][4][4];
  int                row_cas             [2][4][4];
  longint            rows_opened;
  longint            rows_unused_pre;
  longint            rows_unused_prea;

  longint            gap_first = -1;
  bit                gap_maint;
  logic   [3:0][1:0] cke_last;
  longint            gap_longest;
  longint            gap_longest_at = -1;
  longint            gap_count_32;

  function automatic void clear_use();
    foreach (row_open[r, g, b]) row_open[r][g][b] = 1'b0;
    rows_opened      = 0;
    rows_unused_pre  = 0;
    rows_unused_prea = 0;
    gap_first        = -1;
    gap_maint        = 1'b0;
    gap_longest      = 0;
    gap_longest_at   = -1;
    gap_count_32     = 0;
  endfunction

  function automatic longint rows_unused();
    return rows_unused_pre + rows_unused_prea;
  endfunction

  function automatic void close_row(int rank, int bg, int ba, bit all_banks);
    if (!row_open[rank][bg][ba]) return;
    row_open[rank][bg][ba] = 1'b0;
    if (row_cas[rank][bg][ba] != 0) return;
    if (all_banks) rows_unused_prea++;
    else rows_unused_pre++;
  endfunction

  function automatic void note_row(tb_cmd_t cmd);
    int rank = cmd.rank & 1;
    case (cmd.kind)
      CmdAct: begin
        rows_opened++;
        row_open[rank][cmd.bg][cmd.ba] = 1'b1;
        row_cas[rank][cmd.bg][cmd.ba]  = 0;
      end
      CmdRd, CmdWr: row_cas[rank][cmd.bg][cmd.ba]++;
      CmdRda, CmdWra: row_open[rank][cmd.bg][cmd.ba] = 1'b0;
      CmdPre: close_row(rank, cmd.bg, cmd.ba, 1'b0);
      CmdPrea: begin
        for (int g = 0; g < 4; g++) for (int b = 0; b < 4; b++) close_row(rank, g, b, 1'b1);
      end
      default: ;
    endcase
  endfunction

  // A stretch runs over the cycles without a CAS while work is open. It is
  // left out when a maintenance command, a CKE change or an update handshake
  // came after the last CAS, because the rank could not take a CAS for part
  // of it. Work can arrive during a tRFC that began while none was open.
  function automatic void note_gap(bit cas, bit maint);
    longint now = longint'(tb_log::cycle);
    longint length;
    gap_maint |= maint;
    if (!cas && work_open) begin
      if (gap_first < 0) gap_first = now;
      return;
    end
    if (gap_first >= 0 && !gap_maint) begin
      length = now - gap_first;
      if (length >= 32) gap_count_32++;
      if (length > gap_longest) begin
        gap_longest    = length;
        gap_longest_at = gap_first;
      end
    end
    gap_first = -1;
    if (cas) gap_maint = 1'b0;
  endfunction

  function automatic longint command_total();
    longint total = 0;
    foreach (counts[k]) total += counts[k];
    return total;
  endfunction

  function automatic real occupancy();
    if (data_first < 0) return 0.0;
    return 100.0 * real'(data_cycles) / real'(data_last - data_first + 1);
  endfunction

  // ===========================================================================
  // Decode, DDR4 truth table
  // ===========================================================================

  function automatic tb_cmd_t decode(int p);
    tb_cmd_t        cmd;
    logic    [17:0] a;
    a        = dfi_address[p];
    cmd.kind = CmdDes;
    cmd.rank = dfi_cs_n[p][0] ? 1 : 0;
    cmd.bg   = int'(dfi_bg[p]);
    cmd.ba   = int'(dfi_ba[p]);
    cmd.row  = int'(a);
    cmd.col  = int'(a[9:0]);
    cmd.mr   = int'({dfi_bg[p], dfi_ba[p]});
    cmd.op   = int'(a[13:0]);
    cmd.t    = 4 * longint'(tb_log::cycle) + p;
    if (dfi_cs_n[p] == 2'b11) return cmd;
    if (!dfi_act_n[p]) begin
      cmd.kind = CmdAct;
      return cmd;
    end
    case (a[16:14])
      3'b101:  cmd.kind = a[10] ? CmdRda : CmdRd;
      3'b100:  cmd.kind = a[10] ? CmdWra : CmdWr;
      3'b010:  cmd.kind = a[10] ? CmdPrea : CmdPre;
      3'b001:  cmd.kind = dfi_cke[p][cmd.rank] ? CmdRef : CmdSre;
      3'b000:  cmd.kind = CmdMrs;
      3'b110:  cmd.kind = a[10] ? CmdZqcl : CmdZqcs;
      default: cmd.kind = CmdDes;
    endcase
    return cmd;
  endfunction

  initial begin
    clear();
    clear_use();
  end

  always @(negedge clk) begin
    tb_cmd_t     cmd;
    tb_dfi_cmd_t entry;
    int          slot;
    bit          cas;
    bit          maint;
    if (!rst_n) begin
      foreach (row_open[r, g, b]) row_open[r][g][b] = 1'b0;
      gap_first = -1;
      gap_maint = 1'b0;
    end else begin
      cas   = 1'b0;
      maint = dfi_ctrlupd_req || dfi_phyupd_ack || dfi_cke != cke_last;
      for (int p = 0; p < 4; p++) begin
        cmd = decode(p);
        if (cmd.kind != CmdDes) begin
          note_row(cmd);
          if (is_cas(cmd.kind)) cas = 1'b1;
          if (!is_cas(cmd.kind) && !(cmd.kind inside {CmdAct, CmdPre, CmdPrea})) maint = 1'b1;
          counts[cmd.kind]++;
          if (cmd.kind == CmdRef) tb_log::refreshes++;
          if (is_cas(cmd.kind)) begin
            slot = cmd.rank & 1;
            if (cmd.t - cas_last_t[slot][cmd.bg] < ccd_same_bg_min)
              ccd_same_bg_min = cmd.t - cas_last_t[slot][cmd.bg];
            cas_last_t[slot][cmd.bg] = cmd.t;
          end
          if (log_on) begin
            entry.cycle = longint'(tb_log::cycle);
            entry.phase = p;
            entry.cmd   = cmd;
            log_cmds.push_back(entry);
          end
        end
      end
      if (dfi_wrdata_en != 0 || dfi_rddata_en != 0) begin
        if (data_first < 0) data_first = longint'(tb_log::cycle);
        data_last = longint'(tb_log::cycle);
        data_cycles++;
      end
      if (log_on && dfi_rddata_valid != 0) log_rd_valid.push_back(longint'(tb_log::cycle));
      note_gap(cas, maint);
    end
    cke_last = dfi_cke;
  end

endmodule
