// Memory-heavy random mixes through the memory address unit

class avc_sys_test extends avc_test;
  int memory_weight = 10;
  int fault_pct = 3;
  int misalign_pct = 1;

  // Translations come from the memory address unit, not the VCU bench's translation model
  bit through_mau = 1'b1;
  sys_load_return loads;

  virtual function void configure(avc_env env);
    env.knobs.num_instrs = 500;
    env.knobs.weight_load = memory_weight;
    env.knobs.weight_store = memory_weight;

    // Hold the resumed copy until its stopped point retires, because the scalar core dispatches
    // nothing younger than an interrupt point before it takes the interrupt. Loads that wait for
    // their data keep a stopped point in the reserved slot long enough for the difference to show.
    env.knobs.resume_wait_pct = 100;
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
    menv.knobs.stall_cycles = 4000;
    menv.knobs.max_cycles = 200000;
    menv.knobs.progress_every = 0;
    menv.apply_knobs();
  endfunction

  // The LSU model stays silent for instructions the memory address unit answers. An indexed
  // access whose index registers would exceed eight gets a narrower index.
  virtual function void drive(avc_env env, ref avc_in_t in);
    avc_instr instr = env.scalar.current;
    if (!through_mau || !in.disp_valid || instr == null || !instr.is_memory()) return;
    instr.xlate_manual = 1'b1;
    while (instr.mem_mode == MEM_INDEXED && instr.idx_eew != EEW_8
           && (instr.evl + elems_per_group(instr.idx_eew) - 1) / elems_per_group(instr.idx_eew) > 8)
      instr.idx_eew = eew_e'(int'(instr.idx_eew) - 1);
    in.disp.idx_eew = instr.idx_eew;
  endfunction

  // Change the addresses of a memory instruction before the reference model walks it
  virtual function void shape_op(mau_env menv, mau_op op);
  endfunction

  // Figures printed at the end
  virtual function void report(avc_env env, mau_env menv, sys_load_return loads);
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

// Loads and stores outnumber arithmetic about three to one, with page faults, misaligned
// elements, fault-only-first trims, resumed traps, scalar flushes and interrupts
class avc_sys_random_mem_test extends avc_sys_test;
  `avc_register_test(avc_sys_random_mem_test, "sys_random_mem")

  virtual function void more(avc_env env);
    env.knobs.num_instrs = 600;
    env.knobs.weight_mac = urange(1, 3);
    env.knobs.weight_alu = urange(1, 3);
    env.knobs.weight_perm = urange(1, 2);
    env.knobs.weight_load = urange(8, 12);
    env.knobs.weight_store = urange(5, 9);
    env.knobs.flush_pct = 2;
    env.knobs.flush_taken_pct = 30;
    env.knobs.irq_pct = 2;
    env.knobs.irq_busy_pct = 60;
    env.knobs.stall_cycles = 3000;
    env.knobs.max_cycles = 60000;
    fault_pct = urange(3, 6);
    misalign_pct = urange(1, 3);
  endfunction

  virtual function void configure_mau(mau_env menv);
    super.configure_mau(menv);
    menv.knobs.stall_cycles = 3000;
    menv.knobs.max_cycles = 60000;
    menv.knobs.masked_pct = urange(10, 40);
  endfunction

  // Pages above the random window, two for each crossing
  int next_page;
  int trim_setups;
  int trap_setups;

  // A contiguous access that crosses into a fresh faulting page traps or trims inside the
  // instruction, which random pages do too rarely. Half the fault-only-first loads and a few
  // other unit-stride accesses get one.
  virtual function void shape_op(mau_env menv, mau_op op);
    logic [VA_W-1:0] boundary;
    int step = op.nf * op.eb();
    int ahead;
    if (!(op.mode inside {MEM_UNIT, MEM_FOF}) || op.evl - op.vstart < 2) return;
    if (!chance(op.mode == MEM_FOF ? 50 : 8)) return;
    boundary = 64'h6000_0000 + VA_W'(next_page + 1) * 4096;
    next_page += 2;
    ahead = urange(1, min2(op.evl - op.vstart - 1, 4096 / step));
    op.base = boundary - VA_W'(ahead * step) - VA_W'(op.vstart * step);
    menv.map.set(boundary[VA_W-1:PAGE_W] - 1, 1'b0);
    menv.map.set(boundary[VA_W-1:PAGE_W], 1'b1, chance(40));
    if (op.mode == MEM_FOF) trim_setups++;
    else trap_setups++;
  endfunction

  // Every kind of stop and kill the mix is for must have met both blocks
  virtual function void report(avc_env env, mau_env menv, sys_load_return loads);
    string missing = "";
    $display("system: %0d fault-only-first loads and %0d other accesses cross into a faulting page",
             trim_setups, trap_setups);
    if (menv.vcu.traps == 0) missing = {missing, " trap"};
    if (menv.vcu.trims == 0) missing = {missing, " trim"};
    if (menv.vcu.interrupts == 0) missing = {missing, " interrupt stop"};
    if (env.scalar.flushes == 0) missing = {missing, " flush"};
    if (menv.sb.store_accesses == 0) missing = {missing, " store access"};
    if (loads.loads == 0) missing = {missing, " load access"};
    env.sb.check(missing == "", {"the run saw no", missing});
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

// The same mix with every instruction starting at element 0: no random vstart, and stopped
// instructions are not resumed
class avc_sys_mem_from_zero_test extends avc_sys_random_mem_test;
  `avc_register_test(avc_sys_mem_from_zero_test, "sys_mem_from_zero")

  virtual function void more(avc_env env);
    super.more(env);
    env.knobs.vstart_pct = 0;
    env.scalar.resume = 1'b0;
  endfunction
endclass

// Reset of both blocks in mid-traffic, with a dispatch in the first cycle after each one
class avc_sys_reset_midtraffic_test extends avc_sys_random_mem_test;
  `avc_register_test(avc_sys_reset_midtraffic_test, "sys_reset_midtraffic")

  int resets_wanted;

  virtual function void more(avc_env env);
    super.more(env);
    env.knobs.num_instrs = 900;
    env.knobs.dispatch_after_reset = 1'b1;
    resets_wanted = urange(4, 6);
  endfunction

  virtual task run(avc_env env);
    env.wait_reset_done();
    for (int i = 0; i < resets_wanted; i++) begin
      env.wait_cycles(chance(20) ? urange(1, 20) : urange(300, 1500));
      if (env.scalar.generated >= env.knobs.num_instrs) break;

      // Let both blocks hold work before the reset hits them
      while (env.model.size() < 3 && env.scalar.generated < env.knobs.num_instrs) env.wait_cycles(1);
      $display("cycle %0d: reset with %0d VCU entries in flight", env.cycle, env.model.size());
      env.assert_reset(urange(1, 5));
      env.wait_cycles(1);
      while (env.reset_left > 0) env.wait_cycles(1);
    end
    env.wait_idle();
  endtask
endclass

// The same mix behind a slow memory port and a TLB that mostly misses, so the piece queue
// fills, younger loads wait behind stores for their release and load groups wait long for data
class avc_sys_mem_backpressure_test extends avc_sys_random_mem_test;
  `avc_register_test(avc_sys_mem_backpressure_test, "sys_mem_backpressure")

  virtual function void configure_mau(mau_env menv);
    super.configure_mau(menv);
    menv.knobs.mem_ready_pct = urange(10, 25);
    menv.knobs.tlb_ready_pct = urange(20, 50);
    menv.knobs.tlb_hit_pct = urange(5, 30);
    menv.knobs.tlb_miss_max = urange(30, 60);
    menv.knobs.max_cycles = 120000;
    menv.apply_knobs();
  endfunction

  virtual function void more(avc_env env);
    super.more(env);
    env.knobs.num_instrs = 400;
    env.knobs.max_cycles = 120000;
  endfunction
endclass
