// Idle power tests

// Mixed traffic with memory instructions, then every input idle: the flops behind open clock
// gates after 32 idle cycles against the 5% target
class issue_power_idle_test extends issue_test;
  `issue_register_test(issue_power_idle_test, "power_idle")

  localparam int IDLE_CYCLES = 32;
  localparam int ROUNDS = 3;
  localparam int PER_ROUND = 150;

  bit measuring;
  bit quiet_now;
  int idle_cycles;
  int measured;
  int round;

  virtual function void configure(issue_env env);
    env.knobs.num_instrs = PER_ROUND;
    mix(env);
  endfunction

  function void mix(issue_env env);
    env.knobs.weight_load = urange(4, 10);
    env.knobs.weight_store = urange(3, 8);
    env.knobs.masked_pct = urange(20, 50);
    env.knobs.segment_pct = urange(10, 40);
    env.knobs.flush_pm = urange(0, 10);
    env.knobs.trap_pm = urange(0, 10);
  endfunction

  virtual task run(issue_env env);
    for (round = 0; round < ROUNDS; round++) begin
      if (round > 0) begin
        if (!env.knobs.randomize()) $fatal(1, "knob randomization failed");
        mix(env);
        env.apply_knobs();
        env.knobs.num_instrs = env.vcu.generated + PER_ROUND;
      end
      $display("cycle %0d: round %0d of %0d, %0d instructions: %s", env.cycle, round + 1, ROUNDS, PER_ROUND,
               env.knobs.describe());

      // Let every instruction retire and every beat leave, then hold the inputs idle
      while (env.busy()) env.wait_cycles(1);
      $display("cycle %0d: round %0d drained, inputs idle from the next cycle with the ready inputs %s", env.cycle,
               round + 1, round != 1 ? "high" : "low");
      measuring = 1'b1;
      idle_cycles = 0;
      while (measuring) env.wait_cycles(1);
    end
  endtask

  // Hold every input at a constant idle value once nothing is left in the block, with the ready
  // inputs high in the first and last rounds and low in the middle one
  virtual function void drive(issue_env env, ref issue_in_t in);
    bit ready = round != 1;
    quiet_now = measuring && !env.busy();
    if (!quiet_now) return;
    in = '0;
    in.rst_n = 1'b1;
    in.step_ready = {NUM_FUS{ready}};
    in.opnd_ready = ready;
  endfunction

  // Count in the cycle after N idle cycles, so that N clock edges have passed with idle inputs
  virtual function void observe(issue_env env, issue_in_t in, issue_out_t out);
    if (!measuring) return;
    if (!quiet_now) begin
      idle_cycles = 0;
      return;
    end
    if (out.step_valid !== '0 || out.rf_read_valid !== 1'b0 || out.opnd_valid !== 1'b0)
      env.sb.fail($sformatf("a valid output is high after %0d idle cycles: step %b read %b beat %b", idle_cycles,
                            out.step_valid, out.rf_read_valid, out.opnd_valid));
    if (idle_cycles == 1 || idle_cycles == 16) void'(count_flops(env, 1'b0));
    if (idle_cycles == IDLE_CYCLES) begin
      void'(count_flops(env, 1'b1));
      measured++;
      measuring = 1'b0;
    end
    idle_cycles++;
  endfunction

  // The design's own counts of flops behind open clock gates and of every flop
  function bit count_flops(issue_env env, bit target);
    longint enabled = longint'(tb_issue.dut.enabled_flops);
    longint total = longint'(tb_issue.dut.total_flops);
    $display("cycle %0d: after %0d idle cycle%s, idle flops enabled: %0d of %0d (%0.2f%%), target 5%%%s", env.cycle,
             idle_cycles, idle_cycles == 1 ? "" : "s", enabled, total, total > 0 ? 100.0 * enabled / total : 0.0,
             target ? "" : " (for information)");
    if (!target) return 1'b1;
    if (total <= 0) begin
      env.sb.fail("the design reports no flops");
      return 1'b0;
    end
    if (100 * enabled > 5 * total) begin
      env.sb.fail($sformatf("idle flops enabled: %0d of %0d after %0d idle cycles, above the 5%% target", enabled,
                            total, IDLE_CYCLES));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  virtual function void final_check(issue_env env);
    $display("idle flops measured after %0d of %0d rounds", measured, ROUNDS);
    env.sb.check(measured == ROUNDS, $sformatf("idle flops measured after %0d of %0d rounds", measured, ROUNDS));
    env.sb.check(env.refm.reads > 0 && env.refm.beats_taken > 0,
                 $sformatf("the traffic made %0d reads and sent %0d beats", env.refm.reads, env.refm.beats_taken));
  endfunction
endclass
