// Lane issue testbench classes

package avc_issue_tb_pkg;
  import avc_pkg::*;
  import avc_mau_pkg::*;
  import avc_issue_pkg::*;

  `include "issue_types.svh"
  `include "issue_instr.svh"
  `include "issue_knobs.svh"
  `include "issue_source.svh"
  `include "issue_rf_model.svh"
  `include "issue_fu_model.svh"
  `include "issue_scoreboard.svh"
  `include "issue_ref_model.svh"
  `include "issue_vcu_model.svh"
  `include "issue_test.svh"
  `include "issue_coverage.svh"
  `include "issue_env.svh"
  `include "issue_random_tests.svh"
  `include "issue_directed_tests.svh"
  `include "issue_error_tests.svh"
  `include "issue_figure_tests.svh"
  `include "issue_power_tests.svh"
  `include "issue_ring_tests.svh"
  `include "issue_drop_tests.svh"
  `include "issue_replace_tests.svh"
  `include "issue_depth_tests.svh"
  `include "issue_hole_tests.svh"
  `include "issue_stray_kill_tests.svh"

endpackage
