// Operand job ring tests

// Jobs dropped at the young end of the operand job ring, at every ring position (the count of
// memory instructions that owed beats since reset, modulo JOB_DEPTH). Loads dispatched after a
// replacing dispatch, in the next cycle or after a pause, must still get their own beats in order.
class issue_ring_young_drop_test extends issue_directed_test;
  `issue_register_test(issue_ring_young_drop_test, "ring_young_drop")

  typedef struct {
    int young;
    int drops;
    bit older_first;
    bit next_cycle;
  } ring_plan_t;

  localparam int DRAIN_CYCLES = 64;

  ring_plan_t plans[$];
  int positions[$];
  int stream_length = 12;
  bit random_ready;

  // Beats taken in the current round
  vcu_tag_t beat_tags[$];
  logic [VLEN-1:0] beat_data[$];
  int rounds;
  int failed_rounds;

  virtual function void setup(issue_env env);
    env.fast_ports();
    env.knobs.max_errors = 400;
    env.sb.max_printed = 100;
    for (int p = 0; p < JOB_DEPTH; p++) positions.push_back(p);

    // Younger jobs, jobs replaced, the older one replaced first, next load in the following cycle
    for (int next_cycle = 1; next_cycle >= 0; next_cycle--) begin
      plans.push_back('{young: 1, drops: 1, older_first: 1'b0, next_cycle: next_cycle});
      plans.push_back('{young: 2, drops: 1, older_first: 1'b0, next_cycle: next_cycle});
      plans.push_back('{young: 3, drops: 2, older_first: 1'b0, next_cycle: next_cycle});
      plans.push_back('{young: 3, drops: 2, older_first: 1'b1, next_cycle: next_cycle});
      plans.push_back('{young: 2, drops: 2, older_first: 1'b0, next_cycle: next_cycle});
      plans.push_back('{young: 0, drops: 1, older_first: 1'b0, next_cycle: next_cycle});
    end
  endfunction

  static function string plan_text(ring_plan_t plan);
    return $sformatf("%0d younger, %0d replaced%s, next load %s", plan.young, plan.drops,
                     plan.drops > 1 ? (plan.older_first ? " older first" : " youngest first") : "",
                     plan.next_cycle ? "in the next cycle" : "after a pause");
  endfunction

  function issue_instr mask_load(int dst_reg);
    issue_instr load = make(FU_LOAD, EEW_32, 8, 0, 1, 1'b1);
    dst(load, DST_STEP, dst_reg, 0, EEW_32);
    return load;
  endfunction

  virtual task run(issue_env env);
    foreach (positions[p])
      foreach (plans[k]) one_round(env, positions[p], plans[k]);

    // Leave the block empty for the drain at the end, even after a round that failed
    restart(env);
    $display("%0d rounds, %0d failed", rounds, failed_rounds);
  endtask

  task restart(issue_env env);
    env.mau.hold_low = 1'b0;
    env.vcu.retire_hold_until = -1;
    env.assert_reset(2);
    while (env.reset_left > 0) env.wait_cycles(1);
    env.wait_cycles(1);
  endtask

  task one_round(issue_env env, int position, ring_plan_t plan);
    string round = $sformatf("ring position %0d, %s", position, plan_text(plan));
    issue_instr fillers[$];
    issue_instr owing[$];
    issue_instr everyone[$];
    issue_instr victims[$];
    issue_instr head;
    issue_instr replacer;
    issue_instr next_load;
    issue_instr later_load;
    int errors_before = env.sb.errors;

    restart(env);
    beat_tags.delete();
    beat_data.delete();
    rounds++;
    if (rounds % 16 == 1) $display("cycle %0d: round %0d: %s", env.cycle, rounds, round);

    // Set the ring position with finished single-read loads
    for (int i = 0; i < position; i++) fillers.push_back(send(env, mask_load(8 + i % 4), "sets the ring position"));
    wait_all(env, fillers);
    drain(env, round);
    owing = fillers;

    // Head with nine reads; three fill the beat buffer and the rest wait for the operand ready
    env.vcu.retire_hold_until = env.cycle + 100000;
    env.mau.hold_low = 1'b1;
    head = make(FU_LOAD, EEW_8, 256, 0, 1, 1'b1);
    dst(head, DST_STEP, 8, 3, EEW_8);
    src(head, 2, SRC_INDEX, 16, 3, EEW_8);
    owing.push_back(send(env, head, "head, nine reads"));
    for (int j = 0; j < plan.young; j++) owing.push_back(send(env, mask_load(24 + j), "younger, one read"));
    env.wait_dispatched(owing[$]);
    env.wait_cycles(4);

    // Replace the youngest jobs with instructions that owe no beat, with no retire record
    if (plan.young == 0) victims.push_back(head);
    else if (plan.drops == 1) victims.push_back(owing[$]);
    else if (plan.older_first) victims = '{owing[$ - 1], owing[$]};
    else victims = '{owing[$], owing[$ - 1]};
    $assertoff(0, tb_issue.dut);
    foreach (victims[k]) begin
      bit last = k == victims.size() - 1;
      replacer = make(FU_ALU, EEW_32, 8);
      dst(replacer, DST_STEP, 30 + k, 0, EEW_32);
      src(replacer, 0, SRC_STEP, 29, 0, EEW_32);
      env.vcu.replace_target = victims[k];
      env.vcu.replace_armed = 1'b1;
      everyone.push_back(send(env, replacer, "replaces a job, owes no beat"));
      if (last && plan.next_cycle) next_load = send(env, mask_load(27), "in the cycle after the replacement");
      env.wait_dispatched(replacer);
      env.sb.check(env.vcu.replace_victim == victims[k],
                   $sformatf("%s: %s replaced %s, want %s", round, replacer.name(),
                             env.vcu.replace_victim == null ? "nothing" : env.vcu.replace_victim.name(),
                             victims[k].name()));
      env.vcu.replace_victim = null;
      if (!plan.next_cycle) env.wait_cycles(urange(2, 6));
    end
    if (!plan.next_cycle) next_load = send(env, mask_load(27), "after a pause");
    owing.push_back(next_load);
    env.wait_dispatched(next_load);
    if (plan.next_cycle)
      env.sb.check(next_load.dispatch_cycle == replacer.dispatch_cycle + 1,
                   $sformatf("%s: load dispatched in cycle %0d, replacement in %0d", round,
                             next_load.dispatch_cycle, replacer.dispatch_cycle));

    // A second load after a pause, still behind the held head
    env.wait_cycles(urange(3, 8));
    later_load = send(env, mask_load(28), "after a pause");
    owing.push_back(later_load);
    env.wait_dispatched(later_load);
    env.wait_cycles(urange(2, 6));
    $asserton(0, tb_issue.dut);

    // Release the operand port and retirement, and dispatch loads while the reads catch up
    env.mau.hold_low = 1'b0;
    if (random_ready) env.mau.ready_pct = urange(40, 90);
    env.vcu.retire_hold_until = env.cycle;
    for (int k = 0; k < stream_length; k++) begin
      issue_instr load = send(env, mask_load(12 + k % 4), "behind the catching reads");
      owing.push_back(load);
      env.wait_dispatched(load);
      env.wait_cycles(random_ready ? urange(0, 2) : 1);
    end

    // Every instruction done and nothing owed
    foreach (owing[i]) everyone.push_back(owing[i]);
    wait_all(env, everyone);
    drain(env, round);
    env.mau.ready_pct = 100;
    compare_beats(env, round, owing, victims);
    env.sb.check(env.seen_errors == (1 << IERR_REPLACE),
                 $sformatf("%s: error status %b, want only IERR_REPLACE", round, env.seen_errors));
    if (env.sb.errors != errors_before) begin
      failed_rounds++;
      $display("cycle %0d: round %0d failed: %s", env.cycle, rounds, round);
    end
  endtask

  // Wait a bounded time for every owed read and beat
  task drain(issue_env env, string round);
    int waited = 0;
    while ((env.refm.jobs.size() > 0 || env.refm.beats.size() > 0) && waited < DRAIN_CYCLES) begin
      env.wait_cycles(1);
      waited++;
    end
    foreach (env.refm.jobs[i])
      env.sb.fail($sformatf("%s: %s still owes reads %0d to %0d of %0d, %0d cycles after its last step", round,
                            env.refm.jobs[i].name(), env.refm.jobs[i].next_read + 1, env.refm.jobs[i].reads.size(),
                            env.refm.jobs[i].reads.size(), DRAIN_CYCLES));
    foreach (env.refm.beats[i])
      env.sb.fail($sformatf("%s: beat of v%0d for %s never taken", round, env.refm.beats[i].reg_num,
                            env.refm.beats[i].instr.name()));
  endtask

  function string reg_of(issue_env env, logic [VLEN-1:0] data);
    for (int r = 0; r < NUM_REGS; r++) if (env.rf.value[r] === data) return $sformatf("v%0d", r);
    return "no register";
  endfunction

  static function bit replaced(issue_instr instr, issue_instr victims[$]);
    foreach (victims[k]) if (victims[k] == instr) return 1'b1;
    return 1'b0;
  endfunction

  // Beats in program order: every read of each instruction that was not replaced
  function void compare_beats(issue_env env, string round, issue_instr owing[$], issue_instr victims[$]);
    vcu_tag_t want_tags[$];
    vreg_t want_regs[$];
    issue_instr want_instrs[$];
    foreach (owing[i]) begin
      if (replaced(owing[i], victims)) continue;
      foreach (owing[i].reads[r]) begin
        want_tags.push_back(owing[i].tag);
        want_regs.push_back(owing[i].reads[r]);
        want_instrs.push_back(owing[i]);
      end
    end
    for (int b = 0; b < max2(want_tags.size(), beat_tags.size()); b++) begin
      if (b >= beat_tags.size()) begin
        env.sb.fail($sformatf("%s: %0d beats taken, want %0d; first missing is v%0d for %s", round, beat_tags.size(),
                              want_tags.size(), want_regs[b], want_instrs[b].name()));
        return;
      end
      if (b >= want_tags.size()) begin
        env.sb.fail($sformatf("%s: %0d beats taken, want %0d; first extra is tag %0d %s", round, beat_tags.size(),
                              want_tags.size(), beat_tags[b], reg_of(env, beat_data[b])));
        return;
      end
      if (beat_tags[b] != want_tags[b] || beat_data[b] !== env.rf.value[want_regs[b]]) begin
        env.sb.fail($sformatf("%s: beat %0d of %0d is tag %0d %s, want tag %0d v%0d for %s", round, b + 1,
                              want_tags.size(), beat_tags[b], reg_of(env, beat_data[b]), want_tags[b], want_regs[b],
                              want_instrs[b].name()));
        return;
      end
    end
  endfunction

  virtual function void observe(issue_env env, issue_in_t in, issue_out_t out);
    if (in.rst_n === 1'b1 && out.opnd_valid === 1'b1 && in.opnd_ready === 1'b1) begin
      beat_tags.push_back(out.opnd.tag);
      beat_data.push_back(out.opnd.data);
    end
  endfunction
endclass

// The same rounds with a random operand ready and random dispatch gaps once the port is released,
// so that the reads catch up with the younger loads at other cycles
class issue_ring_young_drop_ready_test extends issue_ring_young_drop_test;
  `issue_register_test(issue_ring_young_drop_ready_test, "ring_young_drop_ready")

  virtual function void setup(issue_env env);
    super.setup(env);
    random_ready = 1'b1;
  endfunction
endclass
