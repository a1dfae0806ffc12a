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
    input logic [3:0]       dfi_rddata_valid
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

  initial clear();

  always @(negedge clk) begin
    tb_cmd_t     cmd;
    tb_dfi_cmd_t entry;
    int          slot;
    if (rst_n) begin
      for (int p = 0; p < 4; p++) begin
        cmd = decode(p);
        if (cmd.kind != CmdDes) begin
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
    end
  end

endmodule
