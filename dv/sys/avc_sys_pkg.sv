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

  // Memory-heavy random mix
  class avc_sys_test extends avc_test;
    int memory_weight = 10;
    int fault_pct = 3;
    int misalign_pct = 1;

    virtual function void configure(avc_env env);
      env.knobs.num_instrs = 500;
      env.knobs.weight_load = memory_weight;
      env.knobs.weight_store = memory_weight;
      more(env);
    endfunction

    virtual function void more(avc_env env);
    endfunction

    // Fault rates of the page map, once the memory side exists
    virtual function void configure_mau(mau_env menv);
      menv.knobs.random_traffic = 1'b0;
      menv.knobs.fault_pct = fault_pct;
      menv.knobs.misalign_pct = misalign_pct;
      menv.knobs.phantom_pct = 0;
      menv.knobs.stall_cycles = 20000;
      menv.knobs.max_cycles = 1000000;
      menv.knobs.progress_every = 0;
      menv.apply_knobs();
    endfunction

    // The memory address unit answers every memory instruction, so the LSU model stays silent.
    // An indexed access whose index registers would exceed eight gets a narrower index.
    virtual function void drive(avc_env env, ref avc_in_t in);
      avc_instr instr = env.scalar.current;
      if (!in.disp_valid || instr == null || !instr.is_memory()) return;
      instr.xlate_manual = 1'b1;
      while (instr.mem_mode == MEM_INDEXED && instr.idx_eew != EEW_8
             && (instr.evl + elems_per_group(instr.idx_eew) - 1) / elems_per_group(instr.idx_eew) > 8)
        instr.idx_eew = eew_e'(int'(instr.idx_eew) - 1);
      in.disp.idx_eew = instr.idx_eew;
    endfunction
  endclass

  class avc_sys_random_mix_test extends avc_sys_test;
    `avc_register_test(avc_sys_random_mix_test, "sys_random_mix")
  endclass

  class avc_sys_faults_test extends avc_sys_test;
    `avc_register_test(avc_sys_faults_test, "sys_faults")

    virtual function void more(avc_env env);
      fault_pct = 8;
      misalign_pct = 3;
    endfunction
  endclass

  // Scalar flushes and interrupts over memory traffic
  class avc_sys_flush_irq_test extends avc_sys_test;
    `avc_register_test(avc_sys_flush_irq_test, "sys_flush_irq")

    virtual function void more(avc_env env);
      env.knobs.flush_pct = 3;
      env.knobs.flush_taken_pct = 30;
      env.knobs.irq_pct = 2;
      env.knobs.irq_busy_pct = 50;
      fault_pct = 4;
    endfunction
  endclass

  // Memory instruction for the memory address unit, shaped as the VCU dispatched it
  function automatic mau_op sys_op(mau_env menv, avc_instr instr);
    mau_op op = new();
    op.store = instr.op_class == FU_STORE;
    op.mode = instr.mem_mode;
    op.nf = instr.nf_m1 + 1;
    op.eew = instr.eew;
    op.idx_eew = instr.idx_eew;
    op.evl = instr.evl;
    op.vstart = instr.vstart;
    op.masked = !(op.mode inside {MEM_WHOLE, MEM_MASK}) && chance(menv.knobs.masked_pct);
    menv.fill_addresses(op);
    return op;
  endfunction

  class avc_sys_mau_test extends mau_test;
  endclass
endpackage
