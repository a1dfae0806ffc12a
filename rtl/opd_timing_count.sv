// =============================================================================
// opd_timing_count.sv : one timing rule counter
// =============================================================================

// The counter holds the distance in nCK from the start of the current cycle to
// the first nCK at which the followers of the rule may issue. A follower on
// DFI phase p may therefore issue in the next cycle when that distance is at
// most p + 4. A gap is the same distance seen from the start of the cycle after
// its leading command.
module opd_timing_count
  import opd_pkg::*;
#(
  parameter int unsigned TimerW     = 12,
  parameter int unsigned NumLoads   = 1,
  parameter int unsigned NumTargets = 1
) (
  input logic clk_i,
  input logic rst_ni,

  // Gap of each leading command, from registers only
  input logic [  NumLoads-1:0][TimerW-1:0] gap_i,
  // Leading command in the current pick, at most one
  input logic [  NumLoads-1:0]             load_i,
  // Phase of each follower
  input logic [NumTargets-1:0][       1:0] phase_i,

  output logic [NumTargets-1:0] ok_o
);

  localparam logic [TimerW-1:0] CycleNck = TimerW'(DfiPhases);

  function automatic logic within_next(logic [TimerW-1:0] distance, logic [1:0] phase);
    return (distance[TimerW-1:3] == '0) && (distance[2:0] <= {1'b1, phase});
  endfunction

  logic [    TimerW-1:0]               remain_q;
  logic [    TimerW-1:0]               remain_d;
  logic [    TimerW-1:0]               passed;
  logic [  NumLoads-1:0][  TimerW-1:0] loaded;
  logic [NumTargets-1:0]               remain_ok;
  logic [NumTargets-1:0][NumLoads-1:0] gap_ok;

  // ===========================================================================
  // Readiness for the next cycle
  // ===========================================================================

  // Both outcomes are formed from registers, so the pick only selects
  always_comb begin
    for (int t = 0; t < NumTargets; t++) begin
      remain_ok[t] = within_next(remain_q, phase_i[t]);
      for (int k = 0; k < NumLoads; k++) begin
        gap_ok[t][k] = (gap_i[k][TimerW-1:2] == '0) && (gap_i[k][1:0] <= phase_i[t]);
      end
      ok_o[t] = remain_ok[t] && ((load_i & ~gap_ok[t]) == '0);
    end
  end

  // ===========================================================================
  // Distance update
  // ===========================================================================

  assign passed = (remain_q > CycleNck) ? remain_q - CycleNck : '0;

  // A single rule always reloads the same gap, which covers whatever is left of
  // its last load because the configuration is static. Rules with several
  // gaps keep the longer distance.
  always_comb begin
    remain_d = passed;
    for (int k = 0; k < NumLoads; k++) begin
      if (NumLoads == 1) begin
        loaded[k] = gap_i[k];
      end else begin
        loaded[k] = (gap_i[k] > passed) ? gap_i[k] : passed;
      end
      if (load_i[k]) begin
        remain_d = loaded[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q <= '0;
    end else begin
      remain_q <= remain_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (TimerW >= 4)
    else $error("TimerW must hold the phase compare");
  end

  a_one_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(load_i));
`endif

endmodule
