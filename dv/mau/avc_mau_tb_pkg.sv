// Memory address unit testbench classes

package avc_mau_tb_pkg;
  import avc_pkg::*;
  import avc_mau_pkg::*;

  `include "mau_types.svh"
  `include "mau_op.svh"
  `include "mau_knobs.svh"
  `include "mau_page_map.svh"
  `include "mau_ref_model.svh"
  `include "mau_scoreboard.svh"
  `include "mau_tlb_model.svh"
  `include "mau_mem_model.svh"
  `include "mau_vcu_model.svh"
  `include "mau_vcu_follower.svh"
  `include "mau_test.svh"
  typedef class mau_coverage;
  `include "mau_env.svh"
  `include "mau_coverage.svh"
  `include "mau_random_tests.svh"
  `include "mau_directed_tests.svh"
  `include "mau_operand_tests.svh"
  `include "mau_figure_tests.svh"

endpackage
