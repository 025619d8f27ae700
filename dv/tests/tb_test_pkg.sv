// =============================================================================
// tb_test_pkg.sv : Headway-LSU top-level test sequences
// =============================================================================

package tb_test_pkg;

  import hw_lsu_pkg::*;
  import tb_pkg::*;

  `include "tb_test_base.svh"
  `include "tb_review_tests.svh"
  `include "tb_disamb_tests.svh"
  `include "tb_csb_tests.svh"
  `include "tb_model_tests.svh"
  `include "tb_trace_tests.svh"
  `include "tb_squash_tests.svh"
  `include "tb_pick_tests.svh"
  `include "tb_order_fix_tests.svh"
  `include "tb_split_tests.svh"
  `include "tb_lq_split_tests.svh"
  `include "tb_s2_review_tests.svh"
  `include "tb_order_tests.svh"
  `include "tb_gap_tests.svh"
  `include "tb_replay_tests.svh"
  `include "tb_starve_tests.svh"
  `include "tb_tests.svh"

endpackage
