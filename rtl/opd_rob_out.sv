// =============================================================================
// opd_rob_out.sv : ROB landing stage and R output skid
// =============================================================================

module opd_rob_out
  import opd_pkg::*;
#(
    // verilog_format: off
    localparam int unsigned HalfW = LineW / 2
    // verilog_format: on
) (
    input logic clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Beat sources of this cycle
    input logic land_i,
    input logic direct_i,
    input logic bypass_i,
    input logic bypass_two_i,

    // Beat fields of the burst on R
    input logic [AxiIdW-1:0] id_i,
    input logic              decerr_i,
    input logic              poison_i,
    input logic              upper_i,
    input logic              next_upper_i,
    input logic              last_i,
    input logic              second_last_i,

    // Beat data
    input logic [      1:0][HalfW-1:0] ram_rdata_i,
    input logic                        pre_held_i,
    input logic [HalfW-1:0]            pre_data_i,
    input logic [LineW-1:0]            rret_data_i,
    input logic [      1:0]            rret_poison_i,

    // Occupancy toward the beat issue
    output logic       land_valid_o,
    output logic [1:0] kept_o,

    // AXI read data
    output opd_axi_r_t r_o,
    output logic       r_valid_o,
    input  logic       r_ready_i
);

  // Beat in flight from the ROB RAM to the output stage
  typedef struct packed {
    logic [AxiIdW-1:0] id;
    opd_axi_resp_e     resp;
    logic              last;
    logic              poison;
    logic              upper;
    logic              zero;
  } land_t;

  // ===========================================================================
  // Output stage occupancy
  // ===========================================================================

  logic             out_valid_q;
  logic             skid_valid_q;
  opd_axi_r_t       out_q;
  opd_axi_r_t       skid_q;
  logic             land_valid_q;
  land_t            land_q;
  logic             r_pop;
  logic       [1:0] kept;

  assign r_pop        = out_valid_q && r_ready_i;
  assign kept         = 2'(out_valid_q) + 2'(skid_valid_q) - 2'(r_pop);
  assign kept_o       = kept;
  assign land_valid_o = land_valid_q;

  // ===========================================================================
  // Landing stage
  // ===========================================================================

  land_t land_in;

  always_comb begin
    land_in.id     = id_i;
    land_in.last   = last_i;
    land_in.upper  = upper_i;
    land_in.zero   = decerr_i;
    land_in.poison = !decerr_i && poison_i;
    if (decerr_i) begin
      land_in.resp = AxiRespDecErr;
    end else if (land_in.poison) begin
      land_in.resp = AxiRespSlvErr;
    end else begin
      land_in.resp = AxiRespOkay;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= 1'b0;
      land_q       <= '0;
    end else begin
      land_valid_q <= land_i;
      if (land_i) begin
        land_q <= land_in;
      end
    end
  end

  // ===========================================================================
  // Beats entering the output stage
  // ===========================================================================

  opd_axi_r_t       land_beat;
  opd_axi_r_t       direct_beat;
  opd_axi_r_t       bypass_first;
  opd_axi_r_t       bypass_second;
  opd_axi_r_t       enter_first;
  logic       [1:0] enter_count;
  logic             first_poison;
  logic             second_poison;

  always_comb begin
    land_beat.id   = land_q.id;
    land_beat.resp = land_q.resp;
    land_beat.last = land_q.last;
    land_beat.user = AxiUserW'(land_q.poison);
    land_beat.data = land_q.zero ? '0 : ram_rdata_i[land_q.upper];
  end

  always_comb begin
    direct_beat.id   = land_in.id;
    direct_beat.resp = land_in.resp;
    direct_beat.last = land_in.last;
    direct_beat.user = AxiUserW'(land_in.poison);
    direct_beat.data = pre_held_i ? pre_data_i : ram_rdata_i[land_in.upper];
  end

  assign first_poison  = rret_poison_i[upper_i];
  assign second_poison = rret_poison_i[next_upper_i];

  always_comb begin
    bypass_first.id    = id_i;
    bypass_first.data  = rret_data_i[upper_i*HalfW+:HalfW];
    bypass_first.resp  = first_poison ? AxiRespSlvErr : AxiRespOkay;
    bypass_first.last  = last_i;
    bypass_first.user  = AxiUserW'(first_poison);

    bypass_second.id   = id_i;
    bypass_second.data = rret_data_i[next_upper_i*HalfW+:HalfW];
    bypass_second.resp = second_poison ? AxiRespSlvErr : AxiRespOkay;
    bypass_second.last = second_last_i;
    bypass_second.user = AxiUserW'(second_poison);
  end

  assign enter_first = land_valid_q ? land_beat : direct_i ? direct_beat : bypass_first;
  assign enter_count = 2'(land_valid_q) + 2'(direct_i) + 2'(bypass_i) + 2'(bypass_two_i);

  // ===========================================================================
  // R output register and skid
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      unique case (kept)
        2'd0: begin
          out_valid_q  <= (enter_count != 2'd0);
          skid_valid_q <= (enter_count == 2'd2);
        end
        2'd1: begin
          out_valid_q  <= 1'b1;
          skid_valid_q <= (enter_count != 2'd0);
        end
        default: begin
          out_valid_q  <= 1'b1;
          skid_valid_q <= 1'b1;
        end
      endcase
    end
  end

  // Beat payload is data and needs no reset
  always_ff @(posedge clk_i) begin
    unique case (kept)
      2'd0: begin
        out_q  <= enter_first;
        skid_q <= bypass_second;
      end
      2'd1: begin
        if (r_pop) begin
          out_q <= skid_q;
        end
        skid_q <= enter_first;
      end
      default: begin
      end
    endcase
  end

  assign r_valid_o = out_valid_q;
  assign r_o       = out_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_output_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (3'(kept) + 3'(enter_count)) <= 3'd2);

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_o && !r_ready_i |=> r_valid_o && $stable(
      r_o
  ));

  a_skid_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> out_valid_q);
`endif

endmodule
