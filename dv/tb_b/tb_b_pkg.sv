// =============================================================================
// tb_b_pkg.sv : testbench classes added for build B
// =============================================================================

package tb_b_pkg;
  import mc_pkg::*;
  import tb_pkg::*;

  `include "tb_sb_monitor.svh"
  `include "tb_sideband.svh"

endpackage
