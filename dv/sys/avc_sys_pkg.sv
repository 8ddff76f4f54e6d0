// VCU and memory address unit system tests

// The VCU testbench's models without its tests, several of which reach into its own top
package avc_sys_vcu_pkg;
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
endpackage

package avc_sys_pkg;
  import avc_pkg::*;
  import avc_mau_pkg::*;
  import avc_sys_vcu_pkg::*;
  import avc_mau_tb_pkg::mau_env;
  import avc_mau_tb_pkg::mau_op;
  import avc_mau_tb_pkg::mau_test;
  import avc_mau_tb_pkg::mau_in_t;
  import avc_mau_tb_pkg::mau_out_t;

  `include "sys_load_return.svh"
  `include "sys_tests.svh"
  `include "sys_commit_stall.svh"
endpackage
