// Trap, trim and flush tests

// Random traffic with faults on every memory mode
class avc_random_faults_test extends avc_test;
  `avc_register_test(avc_random_faults_test, "random_faults")

  virtual function void configure(avc_env env);
    env.knobs.num_instrs = 6000;
    env.knobs.fault_pct = urange(15, 30);
    env.knobs.fault_start_pct = 20;
    env.knobs.fault_lower_late_pct = 30;
    env.knobs.stop_above_pct = 50;
    env.knobs.junk_pct = 30;
    env.knobs.resume_wait_pct = 30;
    env.knobs.resume_past_vl_pct = 10;
    env.knobs.vstart_pct = max2(int'(env.knobs.vstart_pct), 5);
    env.knobs.segment_pct = max2(int'(env.knobs.segment_pct), 10);
    env.knobs.progress_every = 2000;
    $display("faults: %0d%% of memory instructions, %0d%% at vstart, %0d%% lower after higher",
             env.knobs.fault_pct, env.knobs.fault_start_pct, env.knobs.fault_lower_late_pct);
  endfunction

  string names[$] = '{"load unit", "load strided", "load indexed", "load fof trap", "load fof trim",
                       "load whole", "load mask", "load segment", "store unit", "store strided",
                       "store indexed", "store whole", "store mask", "store segment",
                       "fault at element 0", "fault at vstart above 0", "lower fault after higher",
                       "resume with vstart at or above vl"};

  // After the random stream, add a faulting instruction for every kind still without an event
  virtual task run(avc_env env);
    env.run_random();
    for (int pass = 0; pass < 4; pass++) begin
      int count[string];
      string missing[$];
      tally(env, count);
      foreach (names[i]) if (count[names[i]] == 0) missing.push_back(names[i]);
      if (missing.size() == 0) break;
      foreach (missing[i]) begin
        if (missing[i] == "resume with vstart at or above vl") env.knobs.resume_past_vl_pct = 100;
        $display("cycle %0d: adding a fault for %s", env.cycle, missing[i]);
        env.scalar.push(top_up(missing[i]));
      end
      env.wait_idle();
    end
  endtask

  function avc_instr top_up(string name);
    avc_instr instr;
    op_class_e cls = name.substr(0, 4) == "store" ? FU_STORE : FU_LOAD;
    case (name)
      "load unit", "store unit", "lower fault after higher": instr = avc_instr::mem(cls, MEM_UNIT, EEW_8, 200);
      "load strided", "store strided": instr = avc_instr::mem(cls, MEM_STRIDED, EEW_16, 100);
      "load indexed", "store indexed": instr = avc_instr::mem(cls, MEM_INDEXED, EEW_32, 40);
      "load fof trap", "load fof trim": instr = avc_instr::mem(FU_LOAD, MEM_FOF, EEW_8, 180);
      "load whole", "store whole": instr = avc_instr::mem(cls, MEM_WHOLE, EEW_64, 0, 0, 2);
      "load mask", "store mask": instr = avc_instr::mem(cls, MEM_MASK, EEW_8, 200);
      "load segment", "store segment": instr = avc_instr::mem(cls, MEM_UNIT, EEW_32, 16, 0, 3);
      "fault at vstart above 0": instr = avc_instr::mem(FU_LOAD, MEM_STRIDED, EEW_8, 64, 9);
      default: instr = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_16, 64);
    endcase
    instr.fault_elem = urange(instr.vstart + 1, instr.evl - 2);
    if (name inside {"load fof trap", "fault at element 0"}) instr.fault_elem = 0;
    if (name == "fault at vstart above 0") instr.fault_elem = instr.vstart;
    if (name == "lower fault after higher") instr.fault_higher = urange(instr.fault_elem + 1, instr.evl - 1);
    return instr;
  endfunction

  function void tally(avc_env env, ref int count[string]);
    foreach (names[i]) count[names[i]] = 0;
    foreach (env.model.events[i]) begin
      avc_event_rec ev = env.model.events[i];
      avc_instr instr = ev.instr;
      string cls;
      int f;
      if (instr == null) continue;
      cls = instr.op_class == FU_LOAD ? "load" : "store";
      f = ev.answer.kind == ANS_TRIM ? int'(ev.answer.vl) : int'(ev.answer.vstart);
      if (instr.nf_m1 > 0) count[{cls, " segment"}]++;
      else if (instr.mem_mode == MEM_FOF)
        count[{cls, ev.answer.kind == ANS_TRIM ? " fof trim" : " fof trap"}]++;
      else count[{cls, " ", mode_name(instr.mem_mode)}]++;
      if (f == 0) count["fault at element 0"]++;
      if (f > 0 && f == instr.vstart) count["fault at vstart above 0"]++;
      if (instr.fault_higher > f) count["lower fault after higher"]++;
      if (instr.refetch != null && instr.refetch.vstart >= instr.refetch.evl && instr.refetch.dispatched)
        count["resume with vstart at or above vl"]++;
    end
  endfunction

  // Require an event of every kind
  virtual function void final_check(avc_env env);
    int count[string];
    string missing = "";
    tally(env, count);
    foreach (names[i]) begin
      $display("faults: %s: %0d events", names[i], count[names[i]]);
      if (count[names[i]] == 0) missing = {missing, " ", names[i]};
    end
    env.sb.check(missing == "", {"no event for:", missing});
  endfunction

  function string mode_name(mem_mode_e mode);
    case (mode)
      MEM_UNIT: return "unit";
      MEM_STRIDED: return "strided";
      MEM_INDEXED: return "indexed";
      MEM_FOF: return "fof";
      MEM_WHOLE: return "whole";
      default: return "mask";
    endcase
  endfunction
endclass

// Branch flushes mixed with traps and trims
class avc_random_flush_test extends avc_test;
  `avc_register_test(avc_random_flush_test, "random_flush")

  int near_decision;

  virtual function void configure(avc_env env);
    env.knobs.num_instrs = 5000;
    env.knobs.flush_pct = urange(5, 15);
    env.knobs.flush_taken_pct = 60;
    env.knobs.branch_delay_max = urange(5, 30);
    env.knobs.fault_pct = urange(8, 15);
    env.knobs.fault_start_pct = 20;
    env.knobs.fault_lower_late_pct = 20;
    env.knobs.stop_above_pct = 50;
    env.knobs.junk_pct = 30;
    env.knobs.resume_wait_pct = 30;
    env.knobs.disp_gap_pct = min2(int'(env.knobs.disp_gap_pct), 20);
    env.knobs.progress_every = 2000;
    $display("flushes: branch point %0d%% a cycle, %0d%% taken, faults %0d%%", env.knobs.flush_pct,
             env.knobs.flush_taken_pct, env.knobs.fault_pct);
  endfunction

  // Once, a flush that names a resolved entry: an error bit and no kill
  int bad_flush_cycle = -1;

  virtual task run(avc_env env);
    env.wait_cycles(urange(2000, 6000));
    while (!env.model.err_predicted[ERR_FLUSH_RESOLVED] && !env.idle()) begin
      avc_trap_entry victim = null;
      // Two older entries keep the victim from retiring before the flush is seen
      foreach (env.model.table_q[i]) begin
        avc_trap_entry e = env.model.at(i);
        if (i >= 2 && e.resolved_cycle < env.cycle - 2 && !e.decided) victim = e;
      end
      if (victim != null && !env.scalar.flush_pending && !env.scalar.branch_valid) begin
        // The design's own check of this input fires on purpose, so it is turned off first
        $display("cycle %0d: assertion u_squash a_flush_not_resolved off", env.cycle);
        $assertoff(0, tb.dut.u_squash.a_flush_not_resolved);
        env.model.expect_err_bits[ERR_FLUSH_RESOLVED] = 1'b1;
        env.scalar.flush(stag_add(victim.disp.stag, -1));
        bad_flush_cycle = env.cycle;
        $display("cycle %0d: flush %0d names the resolved %s", env.cycle, stag_add(victim.disp.stag, -1),
                 victim.name());

        // A kill in the same cycle can take the victim first, so look again
        env.wait_cycles(3);
      end
      env.wait_cycles(1);
    end
    env.wait_idle();
  endtask

  // End an open branch point with a flush while a settled fault waits for its decision
  virtual function void drive(avc_env env, ref avc_in_t in);
    if (!env.scalar.branch_valid || !chance(40)) return;
    foreach (env.model.table_q[i]) begin
      avc_trap_entry e = env.model.at(i);
      if (e.fault_valid && !e.decided && e.settle_cycle != NEVER && e.settle_cycle >= env.cycle - 3) begin
        env.scalar.take_branch(in);
        near_decision++;
        return;
      end
    end
  endfunction

  virtual function void final_check(avc_env env);
    $display("flushes: %0d sent, %0d near a decision; kills by flush %0d, by trap %0d, merged %0d, suppressed events %0d, dispatches killed %0d",
             env.scalar.flushes, near_decision, env.model.flush_kill_count, env.model.trap_kill_count,
             env.model.merged_kill_count, env.model.suppressed_events, env.model.dispatch_killed);
    env.sb.check(env.model.flush_kill_count >= 20,
                 $sformatf("only %0d kills by flush", env.model.flush_kill_count));
    env.sb.check(env.model.trap_kill_count + env.model.merged_kill_count >= 5,
                 $sformatf("only %0d kills by a trap or trim", env.model.trap_kill_count + env.model.merged_kill_count));
    env.sb.check(env.model.dispatch_killed > 0, "no dispatch was killed in its own cycle");
    env.sb.check(bad_flush_cycle > 0 && env.model.err_predicted[ERR_FLUSH_RESOLVED],
                 "no flush of a resolved entry was sent");
  endfunction
endclass

// Shared steps of the directed trap tests
class avc_trap_directed_test extends avc_test;
  virtual function void configure(avc_env env);
    env.knobs.random_traffic = 1'b0;
    env.knobs.resolve_pct = 100;
    env.knobs.resolve_delay_max = 2;
    env.knobs.disp_gap_pct = 0;
    env.knobs.query_pct = 0;
    env.knobs.chain_pct = 0;
    env.knobs.lsu_fast = 1'b0;
    env.knobs.lsu_port_pct = 100;
    env.knobs.lsu_delay_max = 4;
    env.knobs.fu_wait_max = 3;
    env.knobs.fu_withdraw_pct = 0;
    env.knobs.junk_pct = 30;
    env.knobs.max_cycles = 100000;
  endfunction

  // Memory instruction whose every report is sent by the test
  function avc_instr manual_mem(op_class_e cls, mem_mode_e mode, eew_e eew, int vl, int vstart = 0, int nf = 1);
    avc_instr instr = avc_instr::mem(cls, mode, eew, vl, vstart, nf);
    instr.xlate_manual = 1'b1;
    return instr;
  endfunction

  function avc_instr filler();
    case (urange(0, 4))
      0: return avc_instr::arith(FU_MAC, EEW_32, urange(1, 8));
      1: return avc_instr::arith(FU_PERM, EEW_16, urange(1, 16));
      2: return avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, urange(1, 16));
      3: return avc_instr::mem(FU_STORE, MEM_STRIDED, EEW_8, urange(1, 32));
      default: return avc_instr::arith(FU_ALU, EEW_64, urange(1, 4));
    endcase
  endfunction

  function logic [CAUSE_W-1:0] cause_of(avc_instr instr);
    return instr.op_class == FU_STORE ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
  endfunction

  // Clear [lo, hi] in one or two reports of this cycle
  function void clear_span(avc_env env, avc_instr instr, int lo, int hi, bit split);
    int mid;
    if (hi < lo) return;
    if (split && hi > lo) begin
      mid = urange(lo, hi - 1);
      env.lsu.inject(instr, avc_instr::xlate_range(lo, mid));
      env.lsu.inject(instr, avc_instr::xlate_range(mid + 1, hi));
    end else begin
      env.lsu.inject(instr, avc_instr::xlate_range(lo, hi));
    end
  endfunction

  task wait_until_dispatched(avc_env env, avc_instr instr);
    while (!instr.dispatched) env.wait_cycles(1);
  endtask

  task wait_resolved(avc_env env, avc_instr instr);
    avc_trap_entry e;
    wait_until_dispatched(env, instr);
    forever begin
      e = env.model.entry_of(int'(instr.tag));
      if (e == null || e.instr != instr || e.resolved_cycle < env.cycle) break;
      env.wait_cycles(1);
    end
  endtask
endclass

// Trap at the head of a full table, with the lower groups still in flight
class avc_trap_full_table_test extends avc_trap_directed_test;
  `avc_register_test(avc_trap_full_table_test, "trap_full_table")

  int rounds = 24;
  int samples;
  int worst = -1;
  avc_instr head;
  int event_port = -1;
  int latency;
  bit waiting_empty;

  virtual function void configure(avc_env env);
    super.configure(env);
    env.knobs.fu_cpl_delay_max = 2;
  endfunction

  function avc_instr pick_head(int round);
    avc_instr instr;
    case (round % 5)
      0: begin
        instr = manual_mem(FU_LOAD, MEM_UNIT, EEW_8, 256);
        instr.fault_elem = urange(160, 240);
      end
      1: begin
        instr = manual_mem(FU_LOAD, MEM_STRIDED, EEW_16, 128);
        instr.fault_elem = urange(64, 120);
      end
      2: begin
        instr = manual_mem(FU_LOAD, MEM_UNIT, EEW_32, 32, 0, 2);
        instr.fault_elem = urange(17, 31);
      end
      3: begin
        instr = manual_mem(FU_LOAD, MEM_FOF, EEW_8, 256);
        instr.fault_elem = urange(100, 250);
      end
      default: begin
        instr = manual_mem(FU_STORE, MEM_UNIT, EEW_8, 256);
        instr.fault_elem = urange(160, 240);
      end
    endcase
    instr.cpl_wait = urange(18, 24);
    return instr;
  endfunction

  virtual task run(avc_env env);
    for (int round = 0; round < rounds; round++) begin
      int f;
      env.wait_idle();
      head = pick_head(round);
      f = head.fault_elem;
      env.scalar.push(head);
      repeat (NUM_ENTRIES - 1) env.scalar.push(filler());

      // Full table, head resolved, then the fault and the clears below it
      while (env.model.size() < NUM_ENTRIES) env.wait_cycles(1);
      wait_resolved(env, head);
      env.wait_cycles(urange(1, 4));
      clear_span(env, head, 0, f - 1, 1'b0);
      env.lsu.inject(head, avc_instr::xlate_fault(f, cause_of(head), {$urandom(), $urandom()}));
      waiting_empty = 1'b1;
      event_port = -1;
      while (waiting_empty && !head.squashed) env.wait_cycles(1);
      $display("cycle %0d: round %0d, %s, %s at %0d, table empty and ready after %0d cycles", env.cycle,
               round, head.describe(), head.answer.kind.name(), f, latency);
    end
    env.wait_idle();
  endtask

  // Measure from the event to the first cycle with only the reserved entry left and ready high
  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    int others;
    if (!waiting_empty || head == null || !head.dispatched) return;
    if (event_port < 0 && out.ans_event_valid === 1'b1 && out.ans_event.tag == head.tag) event_port = env.cycle;
    if (event_port < 0) return;
    others = env.model.size();
    if (env.model.entry_of(int'(head.tag)) != null && env.model.entry_of(int'(head.tag)).instr == head) others--;
    if (others == 0 && out.disp_ready === 1'b1) begin
      latency = env.cycle - event_port;
      worst = max2(worst, latency);
      samples++;
      waiting_empty = 1'b0;
    end
  endfunction

  virtual function void final_check(avc_env env);
    $display("empty-table latency: %0d cycles (%0d traps at the head of a full table, target 16)", worst, samples);
    env.sb.check(samples == rounds, $sformatf("measured %0d of %0d rounds", samples, rounds));
    env.sb.check(worst >= 0 && worst <= 16, $sformatf("empty-table latency %0d cycles, target 16", worst));
    env.sb.check(env.model.reserved_count > 0, "no decided entry was seen in the reserved slot");
  endfunction
endclass

// Event latency from the report that settles the fault or clears the last older memory entry
class avc_trap_latency_test extends avc_trap_directed_test;
  `avc_register_test(avc_trap_latency_test, "trap_latency")

  int rounds = 40;
  int worst = -1;
  int samples;
  int by_kind[string];

  virtual task run(avc_env env);
    for (int round = 0; round < rounds; round++) begin
      avc_instr older;
      avc_instr target;
      int scenario = round % 6;
      int run_length = urange(0, 12);
      int trigger;
      int f;
      string what;
      env.wait_idle();

      // A run of arithmetic entries, answered before the fault arrives
      for (int i = 0; i < run_length; i++) env.scalar.push(avc_instr::arith(FU_ALU, EEW_32, urange(1, 8)));
      if (scenario == 2) begin
        older = manual_mem(FU_LOAD, MEM_STRIDED, EEW_16, urange(4, 64));
        env.scalar.push(older);
      end
      case (scenario)
        3: target = manual_mem(FU_LOAD, MEM_INDEXED, EEW_32, urange(8, 64));
        4: target = manual_mem(FU_STORE, MEM_UNIT, EEW_16, urange(8, 128), urange(1, 7));
        5: target = manual_mem(FU_LOAD, MEM_FOF, EEW_8, urange(8, 256));
        default: target = manual_mem(chance(50) ? FU_LOAD : FU_STORE, MEM_UNIT, EEW_8, urange(8, 256));
      endcase
      env.scalar.push(target);
      wait_until_dispatched(env, target);
      while (!arithmetic_answered(env, target)) env.wait_cycles(1);
      env.wait_cycles(urange(0, 3));

      case (scenario)
        // Two reports in one cycle settle the fault
        0: begin
          f = urange(target.vstart + 1, target.evl - 1);
          clear_span(env, target, target.vstart, f - 1, 1'b0);
          env.lsu.inject(target, avc_instr::xlate_fault(f, cause_of(target), {$urandom(), $urandom()}));
          env.wait_cycles(1);
          what = "fault and clear in one cycle";
        end
        // The fault first, then the clears below it, two in the last cycle
        1: begin
          f = urange(target.vstart + 2, target.evl - 1);
          env.lsu.inject(target, avc_instr::xlate_fault(f, cause_of(target), {$urandom(), $urandom()}));
          env.wait_cycles(urange(1, 6));
          clear_span(env, target, target.vstart, f - 1, 1'b1);
          env.wait_cycles(1);
          what = "clears after the fault";
        end
        // The fault settles first, the older load clears last
        2: begin
          f = urange(target.vstart, target.evl - 1);
          clear_span(env, target, target.vstart, f - 1, 1'b0);
          env.lsu.inject(target, avc_instr::xlate_fault(f, cause_of(target), {$urandom(), $urandom()}));
          env.wait_cycles(urange(2, 8));
          clear_span(env, older, older.vstart, older.evl - 1, 1'b1);
          env.wait_cycles(1);
          what = "older memory entry clears last";
        end
        // A higher fault first, then the lower one with its clears
        3: begin
          f = urange(target.vstart, target.evl - 2);
          env.lsu.inject(target, avc_instr::xlate_fault(urange(f + 1, target.evl - 1), CAUSE_LOAD_ACCESS,
                                                        {$urandom(), $urandom()}));
          env.wait_cycles(urange(1, 4));
          clear_span(env, target, target.vstart, f - 1, 1'b0);
          env.lsu.inject(target, avc_instr::xlate_fault(f, cause_of(target), {$urandom(), $urandom()}));
          env.wait_cycles(1);
          what = "lower fault after a higher one";
        end
        // A fault at vstart settles at once
        4: begin
          f = target.vstart;
          env.lsu.inject(target, avc_instr::xlate_fault(f, cause_of(target), {$urandom(), $urandom()}));
          env.wait_cycles(1);
          what = "fault at vstart";
        end
        // Fault-only-first: element 0 traps, a later element trims
        default: begin
          f = chance(50) ? 0 : urange(1, target.evl - 1);
          clear_span(env, target, 0, f - 1, 1'b1);
          env.lsu.inject(target, avc_instr::xlate_fault(f, cause_of(target), {$urandom(), $urandom()}));
          env.wait_cycles(1);
          what = f == 0 ? "fault-only-first at element 0" : "fault-only-first trim";
        end
      endcase
      while (env.lsu.inject_steps.size() > 0) env.wait_cycles(1);
      trigger = env.lsu.last_inject_cycle;

      // Wait for the event, then let the scalar core finish the round
      for (int i = 0; i < 40 && target.event_cycle < 0; i++) env.wait_cycles(1);
      if (target.event_cycle < 0) begin
        env.sb.fail($sformatf("round %0d (%s): no event for %s", round, what, target.describe()));
        break;
      end
      worst = max2(worst, target.event_cycle - trigger);
      samples++;
      by_kind[what] = max2(by_kind.exists(what) ? by_kind[what] : 0, target.event_cycle - trigger);
      $display("cycle %0d: round %0d, %s behind %0d arithmetic entries: event %s %0d cycles after the report",
               env.cycle, round, what, run_length, target.answer.kind.name(), target.event_cycle - trigger);
    end
    env.wait_idle();
  endtask

  function bit arithmetic_answered(avc_env env, avc_instr target);
    foreach (env.model.table_q[i]) begin
      if (env.model.table_q[i].instr == target) return 1'b1;
      if (!env.model.table_q[i].answered && !env.model.table_q[i].is_mem) return 1'b0;
    end
    return 1'b1;
  endfunction

  virtual function void final_check(avc_env env);
    foreach (by_kind[what]) $display("trap latency: %s: max %0d cycles", what, by_kind[what]);
    $display("trap latency: max %0d cycles (%0d events, target 4)", worst, samples);
    env.sb.check(samples == rounds, $sformatf("measured %0d of %0d rounds", samples, rounds));
    env.sb.check(worst >= 0 && worst <= 4, $sformatf("trap latency %0d cycles, target 4", worst));
  endfunction
endclass
