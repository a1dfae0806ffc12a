// =============================================================================
// tb_pkg.sv : testbench classes of the top-level environment
// =============================================================================

package tb_pkg;
  import opd_pkg::*;
  import tb_dram_pkg::*;

  `include "tb_util.svh"
  `include "tb_ecc.svh"
  `include "tb_map.svh"
  `include "tb_regs.svh"
  `include "tb_axi_txn.svh"
  `include "tb_ref_model.svh"
  `include "tb_row_audit.svh"
  `include "tb_axi_master.svh"
  `include "tb_apb_master.svh"
  `include "tb_traffic.svh"
  `include "tb_ideal_sched.svh"

endpackage
