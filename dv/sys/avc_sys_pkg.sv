// VCU, memory address unit and issue block system tests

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
  import avc_issue_pkg::*;
  import avc_sys_vcu_pkg::*;
  import avc_mau_tb_pkg::mau_env;
  import avc_mau_tb_pkg::mau_op;
  import avc_mau_tb_pkg::mau_test;
  import avc_mau_tb_pkg::mau_in_t;
  import avc_mau_tb_pkg::mau_out_t;
  import avc_mau_tb_pkg::mau_piece_t;
  import avc_mau_tb_pkg::mau_page_map;
  import avc_mau_tb_pkg::mau_vcu_follower;

  `include "sys_load_return.svh"
  `include "sys_tests.svh"
  `include "sys_commit_stall.svh"
  `include "sys_program.svh"
  `include "sys_state.svh"
  `include "sys_bench.svh"
  `include "sys_seq_model.svh"
  `include "sys_fu.svh"
  `include "sys_issue_model.svh"
  `include "sys_gen.svh"
  `include "sys_data_tests.svh"
  `include "sys_review_tests.svh"
endpackage
