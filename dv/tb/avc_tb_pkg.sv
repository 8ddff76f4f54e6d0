// Andradite-VCU testbench classes

package avc_tb_pkg;
  import avc_pkg::*;

  `include "avc_tb_types.svh"
  `include "avc_instr.svh"
  `include "avc_knobs.svh"
  `include "avc_scoreboard.svh"
  `include "avc_monitor.svh"
  `include "avc_ref_model.svh"
  `include "avc_trap_model.svh"
  `include "avc_scalar_model.svh"
  `include "avc_fu_model.svh"
  `include "avc_lsu_model.svh"
  `include "avc_ce_model.svh"
  `include "avc_test.svh"
  `include "avc_coverage.svh"
  `include "avc_env.svh"
  `include "avc_tests.svh"
  `include "avc_trap_tests.svh"
  `include "avc_directed_tests.svh"
  `include "avc_replay_tests.svh"
  `include "avc_commit_tests.svh"
  `include "avc_power_tests.svh"
  `include "avc_irq_tests.svh"
  `include "avc_cover_tests.svh"
  `include "avc_stop_tests.svh"
  `include "avc_irq_progress_tests.svh"

endpackage
