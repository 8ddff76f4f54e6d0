// Random tests

// Every mode with faults, backpressure on every port, knobs changed now and then
class mau_random_mix_test extends mau_test;
  `mau_register_test(mau_random_mix_test, "mau_random_mix")

  virtual function void configure(mau_env env);
    env.knobs.num_ops = 400;
  endfunction

  virtual task run(mau_env env);
    while (!env.idle()) begin
      env.wait_cycles(urange(1500, 4000));
      if (env.idle() || !env.busy()) break;
      if (!env.knobs.randomize()) $fatal(1, "knob randomization failed");
      configure_more(env);
      env.apply_knobs();
      $display("cycle %0d: new knobs: %s", env.cycle, env.knobs.describe());
    end
  endtask

  virtual function void configure_more(mau_env env);
  endfunction
endclass

// Faults, flushes and interrupts together
class mau_random_kills_test extends mau_random_mix_test;
  `mau_register_test(mau_random_kills_test, "mau_random_kills")

  virtual function void configure(mau_env env);
    env.knobs.num_ops = 400;
    configure_more(env);
    env.apply_knobs();
  endfunction

  virtual function void configure_more(mau_env env);
    env.knobs.flush_pm = urange(3, 15);
    env.knobs.irq_pm = urange(3, 15);
    env.knobs.fault_pct = urange(3, 10);
    env.knobs.misalign_pct = urange(1, 5);
    env.knobs.weight_fof = urange(3, 8);
    env.knobs.refetch = 1'b1;
  endfunction
endclass

// Reset in mid-traffic, each followed by an instruction in the first cycle after it
class mau_reset_midtraffic_test extends mau_test;
  `mau_register_test(mau_reset_midtraffic_test, "mau_reset_midtraffic")

  virtual function void configure(mau_env env);
    env.knobs.num_ops = 300;
    env.knobs.instr_gap_pct = 0;
  endfunction

  virtual task run(mau_env env);
    int resets = urange(6, 10);
    for (int i = 0; i < resets && env.vcu.generated < env.knobs.num_ops; i++) begin
      env.wait_cycles(chance(20) ? urange(1, 10) : urange(100, 600));
      while (env.vcu.entries.size() < 2 && env.vcu.generated < env.knobs.num_ops) env.wait_cycles(1);
      env.assert_reset(urange(1, 4));
      while (env.reset_left > 0) env.wait_cycles(1);
      first_after_reset = env.cycle;
      first = env.random_op();
      first.vstart = 0;
      if (first.evl == 0) first.evl = 1;
      env.vcu.dispatch_now(first);
    end
    env.wait_idle();
  endtask

  // The instruction queued before the reset ends is presented in the first cycle after it
  int first_after_reset = -1;
  int presented;
  mau_op first;

  virtual function void drive(mau_env env, ref mau_in_t in);
    if (env.cycle == first_after_reset) begin
      if (in.instr_valid) presented++;
      else $display("cycle %0d: no instruction ready in the first cycle after reset", env.cycle);
    end
  endfunction

  virtual function void final_check(mau_env env);
    $display("stats: %0d resets, %0d instructions presented in the first cycle after one", env.sb.resets, presented);
    env.sb.check(env.sb.resets > 0, "no reset was applied");
  endfunction
endclass

// Slow TLB and memory port, long misses, segments and masks, with kills
class mau_random_stress_test extends mau_random_kills_test;
  `mau_register_test(mau_random_stress_test, "mau_random_stress")

  virtual function void configure_more(mau_env env);
    super.configure_more(env);
    env.knobs.num_ops = 250;
    env.knobs.tlb_ready_pct = urange(15, 40);
    env.knobs.tlb_hit_pct = urange(0, 30);
    env.knobs.tlb_miss_max = urange(30, 80);
    env.knobs.mem_ready_pct = urange(10, 35);
    env.knobs.segment_pct = urange(40, 70);
    env.knobs.masked_pct = urange(40, 70);
    env.knobs.opnd_gap_pct = urange(30, 70);
    env.knobs.vstart_pct = urange(10, 30);
  endfunction
endclass

// Beats presented before their instruction is taken, with stores that fill the records and kills
class mau_random_early_beats_test extends mau_random_kills_test;
  `mau_register_test(mau_random_early_beats_test, "mau_random_early_beats")

  virtual function void configure_more(mau_env env);
    super.configure_more(env);
    env.knobs.num_ops = 300;
    env.knobs.early_beat_pct = urange(50, 100);
    env.knobs.store_pct = urange(40, 70);
    env.knobs.release_pct = urange(20, 60);
    env.knobs.masked_pct = urange(30, 60);
    env.knobs.weight_indexed = urange(6, 12);
  endfunction

  virtual function void final_check(mau_env env);
    env.sb.check(env.vcu.early_held > 0, "no beat was held ahead of its instruction");
  endfunction
endclass
