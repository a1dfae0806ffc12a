// =============================================================================
// opd_faw_window.sv : four-activate window of one rank
// =============================================================================

module opd_faw_window
  import opd_pkg::*;
#(
  parameter int unsigned TimerW = 12
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [TimerW-1:0] gap_faw_i,
  input  logic [       1:0] act_phase_i,
  input  logic              act_i,
  output logic              ok_o
);

  localparam int unsigned WindowActs = 4;
  localparam logic [TimerW-1:0] CycleNck = TimerW'(DfiPhases);

  function automatic logic within_next(logic [TimerW-1:0] distance, logic [1:0] phase);
    return (distance[TimerW-1:3] == '0) && (distance[2:0] <= {1'b1, phase});
  endfunction

  function automatic logic [TimerW-1:0] step(logic [TimerW-1:0] distance);
    return (distance > CycleNck) ? distance - CycleNck : '0;
  endfunction

  // Entry 0 is the newest ACT and the last entry the oldest of the four
  logic [WindowActs-1:0][TimerW-1:0] window_q;
  logic [WindowActs-1:0][TimerW-1:0] window_d;

  // ===========================================================================
  // Window shift
  // ===========================================================================

  always_comb begin
    if (act_i) begin
      window_d[0] = gap_faw_i;
      for (int i = 1; i < WindowActs; i++) begin
        window_d[i] = step(window_q[i-1]);
      end
    end else begin
      for (int i = 0; i < WindowActs; i++) begin
        window_d[i] = step(window_q[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else begin
      window_q <= window_d;
    end
  end

  // The next ACT waits for the oldest of the last four. An ACT picked now
  // pushes the current oldest out, so the one before it decides.
  assign ok_o = act_i ? within_next(
      window_q[WindowActs-2], act_phase_i
  ) : within_next(
      window_q[WindowActs-1], act_phase_i
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar i = 1; i < WindowActs; i++) begin : g_order
    a_window_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) window_q[i] <= window_q[i-1]);
  end
`endif

endmodule
