// Directed tests for cover points

// Flush older than every entry of a full table, so the kill takes all sixteen
class avc_cover_flush_full_table_test extends avc_dir_trap_base;
  `avc_register_test(avc_cover_flush_full_table_test, "cover_flush_full_table")

  int rounds = 6;
  int full_kills;

  virtual function void configure(avc_env env);
    trap_knobs(env);
  endfunction

  virtual task run(avc_env env);
    for (int round = 0; round < rounds; round++) begin
      avc_instr entries[$];
      avc_instr after[$];
      scalar_tag_t oldest_stag;
      int decision;
      env.wait_idle();

      // Hold the horizon below the first entry, then fill the table
      oldest_stag = stag_add(env.scalar.next_stag, -1);
      env.scalar.branch(oldest_stag);
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        avc_instr instr = chance(50) ? avc_instr::arith(FU_ALU, EEW_32, urange(1, 32)) :
            avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_16, urange(1, 32));
        instr.hold_requests = 1'b1;
        entries.push_back(instr);
        void'(send(env, instr));
      end
      while (env.model.size() < NUM_ENTRIES) env.wait_cycles(1);
      env.wait_cycles(urange(0, 3));

      // Flush every entry, then refill from the head's slot
      decision = env.cycle;
      $display("cycle %0d: round %0d, flush %0d kills the full table, head tag %0d", env.cycle, round, oldest_stag,
               entries[0].tag);
      env.scalar.flush(oldest_stag);
      env.wait_cycles(2);
      foreach (entries[i]) expect_squashed(env, entries[i], decision, $sformatf("round %0d", round));
      if (kill_index(decision + 1) >= 0 && kill_masks[kill_index(decision + 1)] == '1) full_kills++;
      for (int i = 0; i < 3; i++) after.push_back(send(env, avc_instr::arith(FU_MAC, EEW_16, urange(1, 16))).instr);
      env.wait_idle();
      expect_true(env, after[0].tag == entries[0].tag,
                  $sformatf("round %0d: first dispatch after the kill took tag %0d, the oldest killed slot is %0d",
                            round, after[0].tag, entries[0].tag));
      foreach (after[i]) expect_survived(env, after[i], $sformatf("round %0d refill", round));
    end
  endtask

  virtual function void final_check(avc_env env);
    expect_true(env, full_kills == rounds, $sformatf("%0d of %0d kills named all sixteen tags", full_kills, rounds));
    summary(env);
  endfunction
endclass

// A flush in the cycle of a fault-only-first trim decision, younger and older than the load
class avc_cover_flush_with_trim_test extends avc_dir_trap_base;
  `avc_register_test(avc_cover_flush_with_trim_test, "cover_flush_with_trim")

  avc_dir_timing timing = new();
  int merged;
  int suppressed;

  virtual function void configure(avc_env env);
    trap_knobs(env);
  endfunction

  // Branch point A, load M trimmed at element 10, younger Y1 and Y2
  task scenario(avc_env env, bit calibrate, bit older);
    avc_instr branch = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_instr load = avc_instr::mem(FU_LOAD, MEM_FOF, EEW_32, 32);
    avc_instr first = avc_instr::arith(FU_MAC, EEW_32, 32);
    avc_instr second = avc_instr::mem(FU_STORE, MEM_UNIT, EEW_32, 16);
    logic [NUM_ENTRIES-1:0] younger;
    scalar_tag_t point;
    int settle;
    int decision;
    int k;
    string what;
    what = calibrate ? "calibration" : $sformatf("flush %s than M in the trim decision cycle",
                                                  older ? "older" : "younger");
    $display("cycle %0d: %s", env.cycle, what);
    load.xlate_steps.push_back(avc_instr::xlate_range(0, 9, 6));
    load.xlate_steps.push_back(avc_instr::xlate_fault(10, CAUSE_LOAD_PAGE, 64'h10, 2));
    void'(send(env, branch));
    void'(send(env, load));
    void'(send(env, first));
    void'(send(env, second));
    point = older ? branch.stag : first.stag;
    env.scalar.branch(point);
    env.wait_dispatched(load);

    // Flush in the decision cycle predicted from the calibration
    if (!calibrate) begin
      flush_tag = point;
      flush_at = timing.decision(load.disp_cycle);
    end
    env.wait_cycles(40);
    if (calibrate) env.scalar.branch_done();
    env.wait_idle();
    flush_at = -1;

    settle = report_cycle(load, 1'b1, 10);
    if (calibrate) begin
      timing.settle_after_dispatch = settle - load.disp_cycle;
      timing.event_after_settle = load.event_cycle - settle;
      expect_event(env, load, ANS_TRIM, 0, 10, '0, '0, what);
      void'(expect_latency(env, load, settle, what));
      return;
    end
    decision = timing.decision(load.disp_cycle);
    expect_true(env, settle - load.disp_cycle == timing.settle_after_dispatch,
                $sformatf("%s: scenario missed, fault reported %0d cycles after dispatch, calibrated %0d", what,
                          settle - load.disp_cycle, timing.settle_after_dispatch));
    expect_survived(env, branch, what);
    expect_squashed(env, first, decision, what);
    expect_squashed(env, second, decision, what);
    younger = NUM_ENTRIES'(1) << first.tag | NUM_ENTRIES'(1) << second.tag;
    k = kill_index(decision + 1);

    // An older flush removes M with the others, so the trim is never sent
    if (older) begin
      expect_squashed(env, load, decision, what);
      expect_true(env, load.event_cycle < 0,
                  $sformatf("%s: event in cycle %0d for M, which the flush removed", what, load.event_cycle));
      expect_true(env, k >= 0 && kill_masks[k] == (younger | NUM_ENTRIES'(1) << load.tag),
                  $sformatf("%s: kill mask %b in cycle %0d", what, k >= 0 ? kill_masks[k] : '0, decision + 1));
      suppressed++;
      return;
    end

    // A younger flush merges with the trim kill
    expect_event(env, load, ANS_TRIM, 0, 10, '0, '0, what);
    expect_record(env, load, RET_TRIMMED, 0, 10, what);
    expect_true(env, load.event_cycle == decision + 1,
                $sformatf("%s: event in cycle %0d, predicted %0d", what, load.event_cycle, decision + 1));
    expect_true(env, k >= 0 && kill_masks[k] == younger,
                $sformatf("%s: kill mask %b in cycle %0d", what, k >= 0 ? kill_masks[k] : '0, decision + 1));
    expect_true(env, kill_index(decision + 2) < 0, {what, ": second kill broadcast after the merged one"});
    merged++;
  endtask

  virtual task run(avc_env env);
    scenario(env, 1'b1, 1'b0);
    if (!timing.known()) begin
      expect_true(env, 1'b0, "calibration measured nothing");
      return;
    end
    for (int i = 0; i < 4; i++) scenario(env, 1'b0, i[0]);
  endtask

  virtual function void final_check(avc_env env);
    expect_true(env, merged == 2 && suppressed == 2,
                $sformatf("flush met the trim decision younger %0d and older %0d times, expected 2 each", merged,
                          suppressed));
    print_figures(env);
  endfunction
endclass
