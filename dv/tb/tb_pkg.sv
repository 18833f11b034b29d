// =============================================================================
// tb_pkg.sv : testbench classes for the build A top
// =============================================================================

package tb_pkg;
  import mc_pkg::*;

  import "DPI-C" function int tb_flit_crc(input bit [CrcLo-1:0] flit);

  longint tb_cycle;

  function automatic void tb_fail(string msg);
    $display("[%0d] ERROR %s", tb_cycle, msg);
    $fatal(1, "TEST FAILED");
  endfunction

  typedef class tb_wire_monitor;

`include "tb_packet.svh"
`include "tb_model.svh"
`include "tb_axis.svh"
`include "tb_apb.svh"
`include "tb_lane.svh"
`include "tb_wire.svh"
`include "tb_env.svh"

endpackage
