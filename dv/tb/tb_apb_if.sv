// =============================================================================
// tb_apb_if.sv : APB4 register port of the testbench
// =============================================================================

interface tb_apb_if (
    input logic clk_i,
    input logic rst_ni
);
  import opd_pkg::*;

  opd_apb_req_t req;
  opd_apb_rsp_t rsp;
endinterface
