// =============================================================================
// opd_axi_beat_step.sv : next beat address within a 4 KB page
// =============================================================================

module opd_axi_beat_step
  import opd_pkg::*;
#(
    // Number of beats to step over
    parameter  int unsigned Stride = 1,
    localparam int unsigned PageW  = 12
) (
    input  logic           [PageW-1:0] addr_i,
    input  logic           [      2:0] size_i,
    input  opd_axi_burst_e             burst_i,
    input  logic           [PageW-1:0] wrap_mask_i,
    output logic           [PageW-1:0] next_o,
    output logic                       new_line_o
);

  logic [PageW-1:0] aligned;
  logic [PageW-1:0] incremented;

  assign aligned     = addr_i & (PageW'('1) << size_i);
  assign incremented = aligned + (PageW'(Stride) << size_i);

  always_comb begin
    unique case (burst_i)
      AxiBurstFixed: next_o = addr_i;
      AxiBurstWrap:  next_o = (aligned & ~wrap_mask_i) | (incremented & wrap_mask_i);
      default:       next_o = incremented;
    endcase
  end

  // Every FIXED beat is a line of its own
  assign new_line_o = (burst_i == AxiBurstFixed) ||
                      (next_o[PageW-1:LineOffW] != addr_i[PageW-1:LineOffW]);

endmodule
