// =============================================================================
// tb_axi_if.sv : one AXI4 port of the testbench
// =============================================================================

interface tb_axi_if (
    input logic clk_i,
    input logic rst_ni
);
  import opd_pkg::*;

  opd_axi_req_t req;
  opd_axi_rsp_t rsp;
endinterface
