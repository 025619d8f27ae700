// =============================================================================
// tb_lq_pkg.sv : load queue unit testbench classes
// =============================================================================

package tb_lq_pkg;

  import hw_lsu_pkg::*;

  `include "tb_lq_types.svh"
  `include "tb_lq_env.svh"
  `include "tb_lq_tests.svh"
  `include "tb_lq_directed.svh"

endpackage
