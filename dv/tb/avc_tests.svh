// Random tests

// Long random traffic with backpressure everywhere
class avc_random_mix_test extends avc_test;
  `avc_register_test(avc_random_mix_test, "random_mix")

  virtual function void configure(avc_env env);
    env.knobs.num_instrs = 20000;
  endfunction

  // Change regime now and then: new knobs, or a pause that drains the table
  virtual task run(avc_env env);
    while (!env.idle()) begin
      env.wait_cycles_or_idle(urange(1000, 5000));
      if (env.idle()) break;
      if (chance(30)) begin
        env.scalar.pause_until = env.cycle + urange(20, 300);
      end else begin
        if (!env.knobs.randomize()) $fatal(1, "knob randomization failed");
        $display("cycle %0d: new knobs: %s", env.cycle, env.knobs.describe());
      end
    end
  endtask
endclass

// Short tails and fractional LMUL
class avc_random_short_vl_test extends avc_test;
  `avc_register_test(avc_random_short_vl_test, "random_short_vl")

  virtual function void configure(avc_env env);
    env.knobs.num_instrs = 20000;
    env.knobs.short_vl_pct = urange(60, 90);
    env.knobs.frac_lmul_pct = urange(40, 70);
    env.knobs.vstart_pct = urange(5, 20);
  endfunction
endclass

// Reset in mid-traffic, then a dispatch in the first cycle after it
class avc_reset_midtraffic_test extends avc_test;
  `avc_register_test(avc_reset_midtraffic_test, "reset_midtraffic")

  int resets_wanted;
  int gap_min = 500;
  int gap_max = 5000;

  virtual function void configure(avc_env env);
    env.knobs.num_instrs = 20000;
    env.knobs.dispatch_after_reset = 1'b1;
    resets_wanted = urange(10, 16);
  endfunction

  virtual task run(avc_env env);
    env.wait_reset_done();
    for (int i = 0; i < resets_wanted; i++) begin
      // Mostly long stretches of traffic, sometimes a reset soon after the last one
      env.wait_cycles(chance(15) ? urange(1, 20) : urange(gap_min, gap_max));
      if (env.scalar.generated >= env.knobs.num_instrs) break;

      // Let the table hold work before the reset hits it
      while (env.model.size() < 2 && env.scalar.generated < env.knobs.num_instrs) env.wait_cycles(1);
      $display("cycle %0d: reset for a mid-traffic cut with %0d entries in flight", env.cycle,
               env.model.size());
      env.assert_reset(urange(1, 5));
      env.wait_cycles(1);
      while (env.reset_left > 0) env.wait_cycles(1);
    end
    env.wait_idle();
  endtask

  // The dispatch presented in the first cycle after each reset is the next one accepted
  bit was_reset;
  int first_cycle_dispatches;
  int first_cycle_accepted;
  bit waiting;
  scalar_tag_t waiting_stag;
  int waiting_since;
  int longest_wait = -1;

  // Acknowledge of a cut handshake falls, then the request rises and is acknowledged
  function int wait_limit(avc_env env);
    return 2 * int'(env.knobs.ce_delay_max) + 8;
  endfunction

  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    bit accepted;
    if (in.rst_n !== 1'b1) begin
      was_reset = 1'b1;
      waiting = 1'b0;
      return;
    end
    if (was_reset && in.disp_valid === 1'b1) begin
      first_cycle_dispatches++;
      waiting = 1'b1;
      waiting_stag = in.disp.stag;
      waiting_since = env.cycle;
    end
    was_reset = 1'b0;
    if (!waiting) return;

    // Accepted once its clocks run, and nothing overtakes it
    accepted = in.disp_valid === 1'b1 && out.disp_ready === 1'b1;
    if (accepted) begin
      waiting = 1'b0;
      if (in.disp.stag != waiting_stag) begin
        env.sb.fail($sformatf("dispatch stag %0d accepted before stag %0d, presented in the first cycle after reset %0d",
                              in.disp.stag, waiting_stag, waiting_since));
        return;
      end
      first_cycle_accepted++;
      longest_wait = max2(longest_wait, env.cycle - waiting_since);
    end else if (env.cycle - waiting_since == wait_limit(env)) begin
      env.sb.fail($sformatf("dispatch presented in the first cycle after reset %0d not accepted after %0d cycles, %s",
                            waiting_since, wait_limit(env),
                            env.model.power.clock_text(in, out)));
    end
  endfunction

  virtual function void final_check(avc_env env);
    env.sb.check(env.sb.resets >= 1, "no mid-traffic reset took place");
    env.sb.check(first_cycle_dispatches >= env.sb.resets,
                 $sformatf("only %0d of %0d resets were followed by a dispatch in their first cycle",
                           first_cycle_dispatches, env.sb.resets + 1));
    env.sb.check(first_cycle_accepted == first_cycle_dispatches,
                 $sformatf("%0d of %0d dispatches presented in the first cycle after reset were accepted",
                           first_cycle_accepted, first_cycle_dispatches));
    $display("figure: %0d dispatches presented in the first cycle after reset, longest wait for clocks %0d cycles, limit %0d",
             first_cycle_dispatches, longest_wait, wait_limit(env));
  endfunction
endclass

// Table kept full, with dispatch in the cycle of each retirement
class avc_full_table_test extends avc_test;
  `avc_register_test(avc_full_table_test, "full_table")

  virtual function void configure(avc_env env);
    env.knobs.num_instrs = 20000;
    env.knobs.disp_gap_pct = 0;
    env.knobs.resolve_pct = 100;
    env.knobs.resolve_delay_max = urange(0, 4);
    env.knobs.fu_wait_max = urange(8, 20);
    env.knobs.fu_cpl_delay_max = urange(2, 10);
    env.knobs.query_pct = 0;
  endfunction

  virtual function void final_check(avc_env env);
    env.sb.check(env.model.dispatch_on_retire > 100,
                 $sformatf("only %0d dispatches met a retirement in a full table", env.model.dispatch_on_retire));
  endfunction
endclass
