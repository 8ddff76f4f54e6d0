// Random tests

// A short run of every kind with the knobs as drawn
class issue_smoke_test extends issue_test;
  `issue_register_test(issue_smoke_test, "smoke")

  virtual function void configure(issue_env env);
    env.knobs.num_instrs = 60;
  endfunction
endclass

// Every operand use, knobs drawn again now and then
class issue_random_mix_test extends issue_test;
  `issue_register_test(issue_random_mix_test, "random_mix")

  virtual function void configure(issue_env env);
    env.knobs.num_instrs = 500;
    configure_more(env);
  endfunction

  virtual task run(issue_env env);
    while (!env.idle()) begin
      env.wait_cycles(urange(800, 2000));
      if (env.idle() || !env.source_left()) break;
      if (!env.knobs.randomize()) $fatal(1, "knob randomization failed");
      configure_more(env);
      env.apply_knobs();
      $display("cycle %0d: new knobs: %s", env.cycle, env.knobs.describe());
    end
  endtask

  virtual function void configure_more(issue_env env);
  endfunction
endclass

// Segments, masks, indices and vstart above zero in memory-heavy traffic
class issue_random_memory_test extends issue_random_mix_test;
  `issue_register_test(issue_random_memory_test, "random_memory")

  virtual function void configure_more(issue_env env);
    env.knobs.weight_load = urange(6, 10);
    env.knobs.weight_store = urange(4, 10);
    env.knobs.weight_arith = urange(1, 4);
    env.knobs.weight_width = 1;
    env.knobs.weight_perm = 1;
    env.knobs.weight_end = urange(1, 3);
    env.knobs.segment_pct = urange(30, 60);
    env.knobs.masked_pct = urange(30, 70);
    env.knobs.vstart_pct = urange(10, 30);
    env.knobs.reg_window = urange(0, 1);
  endfunction
endclass

// FU ready and completion latency over their whole range, out of order across FUs
class issue_random_latency_test extends issue_random_mix_test;
  `issue_register_test(issue_random_latency_test, "random_latency")

  virtual function void configure_more(issue_env env);
    env.knobs.fu_ready_pct = urange(10, 100);
    env.knobs.latency_min = urange(1, 3);
    env.knobs.latency_max = urange(10, 60);
    env.knobs.opnd_ready_pct = urange(20, 100);
    env.knobs.reg_window = 0;
    env.knobs.spread();
    for (int f = 0; f < NUM_FUS; f++) env.knobs.fu_ready_pct_of[f] = urange(10, 100);
  endfunction
endclass

// Flushes of youngest suffixes, the staged dispatch among them, and flushes that find a step of a
// killed instruction waiting at its FU's port
class issue_random_kills_test extends issue_random_mix_test;
  `issue_register_test(issue_random_kills_test, "random_kills")

  int armed_until = -1;
  int waiting_kills;

  virtual function void configure_more(issue_env env);
    env.knobs.flush_pm = urange(10, 40);
    env.knobs.phantom_pct = urange(30, 90);
    env.knobs.dispatch_gap_pct = urange(0, 20);
  endfunction

  // Hold the FU of a waiting step for the decision and broadcast cycles, then kill from its instruction
  virtual function void drive(issue_env env, ref issue_in_t in);
    if (env.vcu.force_kill) begin
      if (env.cycle > armed_until) begin
        env.vcu.force_kill = 1'b0;
        env.vcu.force_kill_instr = null;
      end
      return;
    end
    if (in.kill_valid || env.vcu.kills.size() > 0 || env.vcu.event_due || !chance(5)) return;
    for (int f = 0; f < NUM_FUS; f++) begin
      issue_instr instr = env.refm.waiting_instr[f];
      if (!env.refm.step_waiting[f] || instr == null || instr.dead(env.cycle) || env.vcu.index_of(instr) < 0) continue;
      in.step_ready[f] = 1'b0;
      env.fus[f].ready_low_until = env.cycle + 2;
      env.vcu.force_kill_instr = instr;
      env.vcu.force_kill = 1'b1;
      armed_until = env.cycle + 2;
      waiting_kills++;
      return;
    end
  endfunction

  virtual function void final_check(issue_env env);
    $display("kills aimed at a waiting step %0d, steps of killed tags presented in the broadcast cycle %0d",
             waiting_kills, env.refm.killed_presented);
    env.sb.check(env.refm.killed_presented >= 5, $sformatf("only %0d kills found a killed step at a port",
                                                          env.refm.killed_presented));
  endfunction
endclass

// Traps, trims and interrupts at legal stops, with their kills
class issue_random_stops_test extends issue_random_mix_test;
  `issue_register_test(issue_random_stops_test, "random_stops")

  virtual function void configure(issue_env env);
    env.knobs.num_instrs = 800;
    configure_more(env);
  endfunction

  virtual function void configure_more(issue_env env);
    env.knobs.trap_pm = urange(40, 100);
    env.knobs.irq_pm = urange(40, 80);
    env.knobs.flush_pm = urange(5, 15);
    env.knobs.weight_load = urange(4, 10);
    env.knobs.weight_store = urange(2, 6);
    env.knobs.phantom_pct = urange(0, 60);
  endfunction
endclass

// Shapes that break a register rule among random traffic, with kills and stops; each malformed
// shape holds its eight offset registers until it is freed
class issue_random_malformed_test extends issue_random_mix_test;
  `issue_register_test(issue_random_malformed_test, "random_malformed")

  virtual function void configure_more(issue_env env);
    env.knobs.odd_pct = urange(10, 30);
    env.knobs.flush_pm = urange(0, 10);
    env.knobs.trap_pm = urange(0, 30);
    env.knobs.irq_pm = urange(0, 20);
    env.knobs.weight_load = urange(3, 10);
  endfunction

  // Shape errors fire the block's assertions
  virtual task run(issue_env env);
    $assertoff(0, tb_issue.dut);
    super.run(env);
    env.wait_idle();
    $asserton(0, tb_issue.dut);
  endtask

  virtual function void final_check(issue_env env);
    int odd = 0;
    int malformed = 0;
    int wrapped = 0;
    foreach (env.vcu.all[i]) begin
      issue_instr instr = env.vcu.all[i];
      if (instr.kind != KIND_DIRECTED || instr.dispatch_cycle == NEVER) continue;
      odd++;
      malformed += int'(instr.malformed);
      wrapped += int'(instr.well_formed);
    end
    $display("odd shapes dispatched %0d: %0d malformed, %0d well-formed with wrapping index reads", odd, malformed,
             wrapped);
    env.sb.check(malformed >= 20, $sformatf("only %0d malformed shapes dispatched", malformed));
  endfunction
endclass

// A full table whose head retires while its slot is dispatched again
class issue_retire_redispatch_test extends issue_random_mix_test;
  `issue_register_test(issue_retire_redispatch_test, "retire_redispatch")

  virtual function void configure_more(issue_env env);
    env.knobs.dispatch_gap_pct = 0;
    env.knobs.retire_pct = urange(15, 50);
    env.knobs.fu_ready_pct = urange(70, 100);
    env.knobs.latency_max = urange(4, 10);
    env.knobs.empty_pct = urange(5, 20);
    env.knobs.spread();
  endfunction

  virtual function void final_check(issue_env env);
    $display("same-cycle redispatches into a retiring slot: %0d", env.vcu.redispatches);
    env.sb.check(env.vcu.redispatches >= 20, $sformatf("only %0d redispatches into a retiring slot",
                                                       env.vcu.redispatches));
  endfunction
endclass

// Reset in mid-traffic, each followed by a dispatch in the first cycle after it
class issue_reset_midtraffic_test extends issue_test;
  `issue_register_test(issue_reset_midtraffic_test, "reset_midtraffic")

  virtual function void configure(issue_env env);
    env.knobs.num_instrs = 400;
    env.knobs.dispatch_gap_pct = 0;
    env.knobs.flush_pm = 5;
    env.knobs.trap_pm = 5;
  endfunction

  virtual task run(issue_env env);
    int resets = urange(6, 10);
    for (int i = 0; i < resets; i++) begin
      env.wait_cycles(chance(20) ? urange(1, 10) : urange(100, 400));
      if (env.vcu.generated + 40 > env.knobs.num_instrs) env.knobs.num_instrs += 60;
      while (env.vcu.entries.size() < 3) env.wait_cycles(1);
      $display("cycle %0d: reset %0d of %0d for %s", env.cycle, i + 1, resets, "mid-traffic");
      env.assert_reset(urange(1, 4));
    end
  endtask

  virtual function void final_check(issue_env env);
    $display("resets %0d, dispatches in the first cycle after a reset %0d", env.resets, env.first_cycle_dispatches);
    env.sb.check(env.resets >= 6, $sformatf("only %0d resets", env.resets));
    env.sb.check(env.first_cycle_dispatches >= env.resets, "a reset was not followed by a dispatch in its first cycle");
  endfunction
endclass
