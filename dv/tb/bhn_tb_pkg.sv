// ============================================================================
// bhn_tb_pkg.sv : testbench models and reference model
// ============================================================================
`include "bhn_defs.vh"

package bhn_tb_pkg;

  `include "bhn_tb_util.svh"
  `include "bhn_tb_tx.svh"
  `include "bhn_tb_sb.svh"
  `include "bhn_tb_core.svh"
  `include "bhn_tb_mesh.svh"
  `include "bhn_tb_mem.svh"
  `include "bhn_tb_dma.svh"
  `include "bhn_tb_env.svh"
  `include "bhn_tb_cov.svh"

endpackage
