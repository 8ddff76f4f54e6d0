// Interrupt tests

// Shared steps: accept records of the model, and checks on the point and the stopped entry
class avc_irq_base extends avc_dir_model_base;
  int rec_index;
  avc_irq_rec cancelled[$];
  int latency_max = -1;
  int accepts_seen;

  virtual function void configure(avc_env env);
    super.configure(env);
    env.knobs.max_cycles = 100000;
  endfunction

  // Level high from the next driven cycle, which is returned
  function int raise(avc_env env);
    env.scalar.raise_irq();
    return env.cycle;
  endfunction

  // Memory instruction whose every report is sent by the test, with its groups requested in order so
  // that no held request for a later group stands in front of an earlier one
  function avc_instr manual_mem(op_class_e cls, mem_mode_e mode, eew_e eew, int vl, int vstart = 0, int nf = 1);
    avc_instr instr = avc_instr::mem(cls, mode, eew, vl, vstart, nf);
    instr.xlate_manual = 1'b1;
    for (int k = 0; k < MAX_GROUPS; k++) if (instr.group_mask[k]) instr.req_order.push_back(k);
    return instr;
  endfunction

  function avc_instr reduction(eew_e eew, int vl);
    avc_instr instr = avc_instr::arith(FU_PERM, eew, vl, 0, GRP_SINGLE);
    instr.no_stop = 1'b1;
    instr.flag_fp = 1'b1;
    return instr;
  endfunction

  // Arithmetic instruction whose groups are requested in order
  function avc_instr ordered(op_class_e cls, eew_e eew, int vl);
    avc_instr instr = avc_instr::arith(cls, eew, vl);
    for (int k = 0; k < MAX_GROUPS; k++) if (instr.group_mask[k]) instr.req_order.push_back(k);
    return instr;
  endfunction

  // Next accepted request of the model; cancelled ones are kept aside
  function avc_irq_rec take_record(avc_env env);
    while (rec_index < env.model.irqs.size()) begin
      avc_irq_rec r = env.model.irqs[rec_index];
      rec_index++;
      if (r.accept >= 0) return r;
      cancelled.push_back(r);
    end
    return null;
  endfunction

  task wait_accept(avc_env env, string what, int limit, output avc_irq_rec r);
    r = null;
    for (int i = 0; i < limit && r == null; i++) begin
      env.wait_cycles(1);
      r = take_record(env);
    end
    expect_true(env, r != null, $sformatf("%s: no interrupt accept within %0d cycles", what, limit));
    if (r != null) accepts_seen++;
  endtask

  // No accept at all for limit cycles
  task expect_quiet(avc_env env, int limit, string what);
    avc_irq_rec r = null;
    for (int i = 0; i < limit && r == null; i++) begin
      env.wait_cycles(1);
      r = take_record(env);
    end
    expect_true(env, r == null, $sformatf("%s: unexpected accept in cycle %0d", what, r != null ? r.accept : -1));
  endtask

  task wait_grants(avc_env env, avc_instr instr, logic [MAX_GROUPS-1:0] mask, string what);
    avc_trap_entry e;
    env.wait_dispatched(instr);
    for (int i = 0; i < 300; i++) begin
      e = env.model.entry_of(int'(instr.tag));
      if (e != null && e.instr == instr && (e.granted & mask) == mask) return;
      env.wait_cycles(1);
    end
    expect_true(env, 1'b0, $sformatf("%s: groups %b never granted to %s", what, mask, instr.describe()));
  endtask

  task wait_release(avc_env env, avc_instr instr, int limit, string what);
    avc_trap_entry e;
    env.wait_dispatched(instr);
    for (int i = 0; i < 300; i++) begin
      e = env.model.entry_of(int'(instr.tag));
      if (e != null && e.instr == instr && e.rel_any && e.rel_limit >= limit) return;
      env.wait_cycles(1);
    end
    expect_true(env, 1'b0, $sformatf("%s: release never reached %0d for %s", what, limit, instr.describe()));
  endtask

  // Case, point, vstart and the cycles from the rise of the level
  function void expect_accept(avc_env env, avc_irq_rec r, avc_irq_case_e kind, avc_instr point, int vstart,
                              int rise, int latency, string what);
    string seen;
    if (r == null) return;
    seen = $sformatf("%s, accept in %0d with stag %0d after %b idle %b vstart %0d", r.describe(), r.accept,
                     r.seen.stag, r.seen.after, r.seen.idle, r.seen.vstart);
    expect_true(env, r.point_case == kind && r.instr == point,
                $sformatf("%s: scenario missed, expected %s at %s, model chose %s", what, kind.name(),
                          point != null ? point.describe() : "no entry", seen));
    expect_true(env, int'(r.seen.vstart) == vstart && r.seen.idle == (kind == IRQ_IDLE) &&
                r.seen.after == (kind == IRQ_AFTER) && (point == null ? r.seen.stag == '0 : r.seen.stag == point.stag),
                $sformatf("%s: %s, expected vstart %0d", what, seen, vstart));
    expect_true(env, r.accept - rise == latency,
                $sformatf("%s: accept %0d cycles after the level rose in %0d, expected %0d", what, r.accept - rise,
                          rise, latency));
    latency_max = max2(latency_max, r.accept - rise);
    figures.push_back($sformatf("%s: %s accept %0d cycles after the rise", what, kind.name(), r.accept - rise));
  endfunction

  // Nothing at or above the stop granted after the accept, limit S after it, no report, record at S
  function void expect_stopped(avc_env env, avc_instr instr, int stop, int accept, string what);
    int elems = elems_per_group(instr.eew);
    expect_true(env, instr.retired && instr.ret.outcome == RET_INTERRUPTED && int'(instr.ret.vstart) == stop &&
                int'(instr.ret.vl) == instr.vl,
                $sformatf("%s: retired %0b outcome %s vstart %0d vl %0d, expected RET_INTERRUPTED %0d %0d: %s", what,
                          instr.retired, instr.ret.outcome.name(), instr.ret.vstart, instr.ret.vl, stop, instr.vl,
                          instr.describe()));
    for (int k = 0; k < MAX_GROUPS; k++) begin
      int cycles[$];
      int limits[$];
      if (!instr.group_mask[k]) continue;
      grants_of(instr, k, cycles, limits);
      foreach (cycles[i]) begin
        if (cycles[i] <= accept) continue;
        expect_true(env, (k / instr.nf) * elems < stop && limits[i] == stop,
                    $sformatf("%s: group %0d granted in %0d after the accept of %0d with limit %0d, stop %0d", what,
                              k, cycles[i], accept, limits[i], stop));
      end
    end
    if (instr.is_memory())
      expect_true(env, last_report(instr) <= accept,
                  $sformatf("%s: translation report in %0d after the accept of %0d", what, last_report(instr),
                            accept));
    if (instr.op_class == FU_STORE)
      expect_true(env, max_release(instr) == stop,
                  $sformatf("%s: store released to %0d, stop %0d", what, max_release(instr), stop));
  endfunction

  // Requests for the groups at or above the stop in the accept window, and none after it
  function void expect_withdrawn(avc_env env, avc_instr instr, int stop, int accept, string what);
    int elems = elems_per_group(instr.eew);
    for (int k = 0; k < MAX_GROUPS; k++) begin
      if (!instr.group_mask[k] || (k / instr.nf) * elems < stop) continue;
      for (int c = accept + 1; c <= accept + 8; c++)
        expect_true(env, !requested(instr, c, k / instr.nf),
                    $sformatf("%s: group %0d requested in %0d, after the accept of %0d", what, k, c, accept));
    end
  endfunction

  function bit requested_any(avc_instr instr, int first, int last, int group);
    for (int c = first; c <= last; c++) if (requested(instr, c, group)) return 1'b1;
    return 1'b0;
  endfunction

  virtual function void final_check(avc_env env);
    figures.push_back($sformatf("%0d accepts, %0d cancelled requests, longest rise to accept %0d cycles", accepts_seen,
                                cancelled.size(), latency_max));
    print_figures(env);
  endfunction
endclass

// A reduction that has written, one that has not, and one behind a stopped older entry
class avc_irq_behind_reduction_test extends avc_irq_base;
  `avc_register_test(avc_irq_behind_reduction_test, "irq_behind_reduction")

  task written_case(avc_env env, eew_e eew, int vl);
    avc_instr older = avc_instr::arith(FU_ALU, EEW_32, 16);
    avc_instr sum = reduction(eew, vl);
    avc_instr younger = avc_instr::arith(FU_MAC, EEW_32, 8);
    avc_irq_rec r;
    int rise;
    string what = $sformatf("reduction eew %0d vl %0d granted", 8 << int'(eew), vl);
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    sum.cpl_wait = 20;
    younger.hold_requests = 1'b1;
    void'(send(env, older));
    void'(send(env, sum));
    void'(send(env, younger));
    wait_grants(env, sum, 8'b1, what);
    env.wait_dispatched(younger);
    rise = raise(env);
    wait_accept(env, what, 40, r);
    env.wait_idle();
    if (r == null) return;
    expect_accept(env, r, IRQ_AFTER, sum, 0, rise, 3, what);
    expect_true(env, probe.find(sum).cpl[0] > r.accept,
                $sformatf("%s: scenario missed, the reduction completed in %0d before the accept", what,
                          probe.find(sum).cpl[0]));
    expect_survived(env, older, what);
    expect_survived(env, sum, what);
    expect_squashed(env, younger, r.accept, what);
  endtask

  task unwritten_case(avc_env env);
    avc_instr sum = reduction(EEW_64, 32);
    avc_instr younger = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_irq_rec r;
    int rise;
    string what = "reduction at the head with nothing written";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    sum.hold_requests = 1'b1;
    younger.hold_requests = 1'b1;
    void'(send(env, sum));
    void'(send(env, younger));
    wait_resolved(env, younger);
    env.wait_cycles(3);
    rise = raise(env);
    wait_accept(env, what, 40, r);
    env.wait_idle();
    if (r == null) return;
    expect_accept(env, r, IRQ_HEAD, sum, 0, rise, 3, what);
    expect_squashed(env, sum, r.accept, what);
    expect_squashed(env, younger, r.accept, what);
  endtask

  // An older two-group entry written below its second group is the point; the reduction goes whole
  task stopped_older_case(avc_env env);
    avc_instr older = ordered(FU_ALU, EEW_8, 64);
    avc_instr sum = reduction(EEW_16, 48);
    avc_irq_rec r;
    int rise;
    string what = "reduction behind an older entry with its first group granted";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    older.hold_from = 1;
    older.cpl_wait = 6;
    sum.hold_requests = 1'b1;
    void'(send(env, older));
    void'(send(env, sum));
    wait_grants(env, older, 8'b1, what);
    env.wait_dispatched(sum);
    env.wait_cycles(2);
    rise = raise(env);
    wait_accept(env, what, 40, r);
    older.hold_from = NEVER;
    env.wait_idle();
    if (r == null) return;
    expect_accept(env, r, IRQ_STOP, older, 32, rise, 3, what);
    expect_stopped(env, older, 32, r.accept, what);
    expect_squashed(env, sum, r.accept, what);
  endtask

  virtual task run(avc_env env);
    written_case(env, EEW_32, 64);
    written_case(env, EEW_8, 200);
    unwritten_case(env);
    stopped_older_case(env);
    env.wait_idle();
  endtask
endclass

// An LMUL=8 vadd with its first three groups granted, behind a younger writer or alone
class avc_irq_behind_long_vadd_test extends avc_irq_base;
  `avc_register_test(avc_irq_behind_long_vadd_test, "irq_behind_long_vadd")

  task vadd_case(avc_env env, int writer_groups);
    avc_instr vadd = ordered(FU_ALU, EEW_8, 256);
    avc_instr writer = ordered(FU_MAC, EEW_32, writer_groups * 8);
    avc_instr tail = avc_instr::arith(FU_PERM, EEW_16, 16);
    avc_irq_rec r;
    int rise;
    string what = writer_groups == 0 ? "LMUL=8 vadd alone" :
        $sformatf("LMUL=8 vadd with a younger writer of %0d groups", writer_groups);
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    vadd.hold_from = 3;
    vadd.cpl_wait = 10;
    writer.hold_from = writer_groups > 1 ? 2 : NEVER;
    tail.hold_requests = 1'b1;
    void'(send(env, vadd));
    if (writer_groups > 0) void'(send(env, writer));
    void'(send(env, tail));
    wait_grants(env, vadd, 8'b111, what);
    if (writer_groups > 0) wait_grants(env, writer, writer_groups > 1 ? 8'b11 : 8'b1, what);
    env.wait_dispatched(tail);
    rise = raise(env);

    // The vadd's later groups ask during the hold
    env.wait_cycles(1);
    vadd.hold_from = NEVER;
    wait_accept(env, what, 40, r);
    vadd.hold_from = NEVER;
    env.wait_idle();
    if (r == null) return;
    expect_squashed(env, tail, r.accept, what);
    if (writer_groups == 0) begin
      expect_accept(env, r, IRQ_STOP, vadd, 96, rise, 3, what);
      expect_stopped(env, vadd, 96, r.accept, what);
      expect_withdrawn(env, vadd, 96, r.accept, what);
      return;
    end
    expect_survived(env, vadd, what);
    if (writer_groups > 1) begin
      expect_accept(env, r, IRQ_STOP, writer, 16, rise, 3, what);
      expect_stopped(env, writer, 16, r.accept, what);
    end else begin
      expect_accept(env, r, IRQ_AFTER, writer, 0, rise, 3, what);
      expect_survived(env, writer, what);
    end
    expect_true(env, requested_any(vadd, rise + 1, r.accept, 3),
                $sformatf("%s: scenario missed, vadd group 3 not requested in the hold", what));
  endtask

  virtual task run(avc_env env);
    vadd_case(env, 1);
    vadd_case(env, 4);
    vadd_case(env, 0);
    env.wait_idle();
  endtask
endclass

// Loads with a frontier part way, an unsettled higher fault, and a head that nothing has written
class avc_irq_behind_partial_load_test extends avc_irq_base;
  `avc_register_test(avc_irq_behind_partial_load_test, "irq_behind_partial_load")

  task partial_case(avc_env env, eew_e eew, int vl, int cleared, bit higher_fault);
    avc_instr load = manual_mem(FU_LOAD, MEM_UNIT, eew, vl);
    avc_instr user = avc_instr::arith(FU_ALU, EEW_32, 8);
    int elems = elems_per_group(eew);
    logic [MAX_GROUPS-1:0] mask = '0;
    int stop = 0;
    avc_irq_rec r;
    int rise;
    string what = $sformatf("load eew %0d vl %0d cleared below %0d%s", 8 << int'(eew), vl, cleared,
                            higher_fault ? ", fault above" : "");
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    for (int g = 0; g < MAX_GROUPS; g++)
      if (load.group_mask[g] && min2((g + 1) * elems, vl) <= cleared) begin
        mask[g] = 1'b1;
        stop = (g + 1) * elems;
      end
    void'(send(env, load));
    void'(send(env, user));
    wait_resolved(env, load);
    env.wait_dispatched(user);
    env.wait_cycles(3);
    if (higher_fault) env.lsu.inject(load, avc_instr::xlate_fault(vl - 3, CAUSE_LOAD_PAGE, 64'h1234));
    env.lsu.inject(load, avc_instr::xlate_range(0, cleared - 1));
    wait_grants(env, load, mask, what);
    env.wait_cycles(2);
    rise = raise(env);
    wait_accept(env, what, 40, r);
    env.wait_idle();
    if (r == null) return;
    expect_accept(env, r, IRQ_STOP, load, stop, rise, 3, what);
    expect_stopped(env, load, stop, r.accept, what);
    expect_withdrawn(env, load, stop, r.accept, what);
    expect_squashed(env, user, r.accept, what);
    expect_true(env, load.event_cycle < 0, $sformatf("%s: event in %0d for the stopped load", what, load.event_cycle));
  endtask

  task head_case(avc_env env);
    avc_instr load = manual_mem(FU_LOAD, MEM_STRIDED, EEW_16, 60, 5);
    avc_instr user = avc_instr::arith(FU_MAC, EEW_32, 8);
    avc_irq_rec r;
    int rise;
    string what = "load at the head with no element cleared";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    void'(send(env, load));
    void'(send(env, user));
    wait_resolved(env, load);
    env.wait_dispatched(user);
    env.wait_cycles(3);
    env.lsu.inject(load, avc_instr::xlate_range(20, 59));
    env.wait_cycles(2);
    rise = raise(env);
    wait_accept(env, what, 40, r);
    env.wait_idle();
    if (r == null) return;
    expect_accept(env, r, IRQ_HEAD, load, 5, rise, 3, what);
    expect_squashed(env, load, r.accept, what);
    expect_squashed(env, user, r.accept, what);
  endtask

  virtual task run(avc_env env);
    partial_case(env, EEW_8, 256, 100, 1'b0);
    partial_case(env, EEW_16, 100, 70, 1'b1);
    partial_case(env, EEW_64, 16, 9, 1'b0);
    head_case(env);
    env.wait_idle();
  endtask
endclass

// A long stream of resolved vfmaccs with random raises of the level
class avc_irq_behind_vfmacc_stream_test extends avc_irq_base;
  `avc_register_test(avc_irq_behind_vfmacc_stream_test, "irq_behind_vfmacc_stream")

  virtual function void configure(avc_env env);
    super.configure(env);
    env.scalar.refetch = 1'b1;
    env.scalar.resume = 1'b1;
    env.knobs.fu_cpl_delay_max = 4;
    env.knobs.irq_pct = 30;
    env.knobs.irq_gap_min = 4;
    env.knobs.irq_gap_max = 24;
  endfunction

  virtual task run(avc_env env);
    for (int i = 0; i < 300; i++) begin
      eew_e eew = chance(50) ? EEW_32 : EEW_64;
      avc_instr instr = avc_instr::arith(FU_MAC, eew, urange(1, 8 * elems_per_group(eew)));
      instr.flag_fp = 1'b1;
      instr.update();
      env.scalar.push(instr);
    end
    env.wait_idle();
    env.knobs.irq_pct = 0;
    env.scalar.lower_irq();
    env.wait_cycles(10);
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    avc_irq_rec r = take_record(env);
    int stops;
    int count;
    while (r != null) begin
      count++;
      if (r.point_case == IRQ_STOP) stops++;
      latency_max = max2(latency_max, r.latency);
      r = take_record(env);
    end
    expect_true(env, count >= 20 && stops >= 5, $sformatf("%0d accepts, %0d of them stopped a vfmacc", count, stops));
    expect_true(env, latency_max >= 3 && latency_max <= 12,
                $sformatf("longest rise to accept %0d cycles behind vfmaccs, requirement 12", latency_max));
    $display("figure: interrupt accept behind resolved vfmaccs: max %0d cycles from the rise over %0d accepts (%0d stopped), requirement 12",
             latency_max, count, stops);
    super.final_check(env);
  endfunction
endclass

// Empty table: idle accepts, arming, an early drop, and a dispatch in the start cycle
class avc_irq_empty_table_test extends avc_irq_base;
  `avc_register_test(avc_irq_empty_table_test, "irq_empty_table")

  virtual task run(avc_env env);
    avc_irq_rec r;
    avc_instr warm;
    avc_instr late;
    int rise;
    string what;

    what = "empty table";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_cycles(5);
    rise = raise(env);
    wait_accept(env, what, 20, r);
    expect_accept(env, r, IRQ_IDLE, null, 0, rise, 3, what);
    if (r != null)
      expect_true(env, kill_index(r.accept + 1) < 0, $sformatf("%s: kill broadcast after an idle accept", what));

    // Kept high after the accept: not armed until a low cycle
    what = "level kept high after the accept";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_cycles(5);
    env.scalar.irq_keep = 1'b1;
    rise = raise(env);
    wait_accept(env, what, 20, r);
    expect_accept(env, r, IRQ_IDLE, null, 0, rise, 3, what);
    expect_quiet(env, 20, what);
    env.scalar.lower_irq();
    env.wait_cycles(1);
    env.scalar.irq_keep = 1'b0;
    rise = raise(env);
    wait_accept(env, {what, ", then lowered for one cycle"}, 20, r);
    expect_accept(env, r, IRQ_IDLE, null, 0, rise, 3, {what, ", then lowered for one cycle"});

    // Lowered in the first hold cycle: the accept still comes, and the block is armed after it
    what = "level lowered in the first hold cycle";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_cycles(5);
    rise = raise(env);
    env.wait_cycles(1);
    env.scalar.lower_irq();
    wait_accept(env, what, 20, r);
    expect_accept(env, r, IRQ_IDLE, null, 0, rise, 3, what);
    rise = raise(env);
    wait_accept(env, {what, ", raised again after the accept"}, 20, r);
    expect_accept(env, r, IRQ_IDLE, null, 0, rise, 3, {what, ", raised again after the accept"});

    // Lowered in the hold, raised again in the accept cycle: low cycles before the accept do not arm
    what = "level raised again in the accept cycle";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_cycles(5);
    rise = raise(env);
    env.wait_cycles(1);
    env.scalar.lower_irq();
    env.wait_cycles(2);
    env.scalar.irq_keep = 1'b1;
    void'(raise(env));
    wait_accept(env, what, 20, r);
    expect_accept(env, r, IRQ_IDLE, null, 0, rise, 3, what);
    expect_quiet(env, 15, what);
    env.scalar.lower_irq();
    env.scalar.irq_keep = 1'b0;
    env.wait_cycles(3);

    // An instruction dispatched in the start cycle is valid in T + 1 and is the point
    what = "dispatch in the start cycle";
    $display("cycle %0d: %s", env.cycle, what);
    warm = avc_instr::arith(FU_ALU, EEW_32, 8);
    late = avc_instr::arith(FU_ALU, EEW_32, 8);
    void'(send(env, warm));
    env.wait_retired(warm);
    env.wait_cycles(2);
    void'(send(env, late));
    rise = raise(env);
    wait_accept(env, what, 20, r);
    env.wait_idle();
    expect_true(env, late.disp_cycle == rise, $sformatf("%s: scenario missed, dispatched in %0d, level raised in %0d",
                                                        what, late.disp_cycle, rise));
    expect_accept(env, r, IRQ_HEAD, late, 0, rise, 3, what);
    if (r != null) expect_squashed(env, late, r.accept, what);
    env.wait_idle();
  endtask
endclass

// Faults that settle in the start cycle or in the hold, and a trap outstanding while flushed
class avc_irq_with_trap_test extends avc_irq_base;
  `avc_register_test(avc_irq_with_trap_test, "irq_with_trap")

  int trap_first;
  int irq_first;

  // Fault at 200; the report that clears the elements below it comes in the cycle the level rises
  task settle_at_start(avc_env env, bit written);
    avc_instr load = manual_mem(FU_LOAD, MEM_UNIT, EEW_8, 256);
    avc_instr user = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_irq_rec r;
    int rise;
    string what = $sformatf("fault settled in the start cycle, load %s", written ? "written to 96" : "unwritten");
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    void'(send(env, load));
    void'(send(env, user));
    wait_resolved(env, load);
    env.wait_dispatched(user);
    env.wait_cycles(3);
    env.lsu.inject(load, avc_instr::xlate_fault(200, CAUSE_LOAD_PAGE, 64'h2000));
    if (written) begin
      env.lsu.inject(load, avc_instr::xlate_range(0, 99));
      wait_grants(env, load, 8'b111, what);
    end
    env.wait_cycles(3);
    env.lsu.inject(load, avc_instr::xlate_range(written ? 100 : 0, 199));
    rise = raise(env);
    wait_accept(env, what, 40, r);
    env.wait_idle();
    if (r == null) return;
    expect_true(env, report_cycle(load, 1'b0, written ? 100 : 0) == rise,
                $sformatf("%s: scenario missed, settling report in %0d, rise in %0d", what,
                          report_cycle(load, 1'b0, written ? 100 : 0), rise));
    expect_true(env, load.event_cycle < 0, $sformatf("%s: event in %0d for the load", what, load.event_cycle));
    expect_squashed(env, user, r.accept, what);
    if (written) begin
      expect_accept(env, r, IRQ_STOP, load, 96, rise, 3, what);
      expect_stopped(env, load, 96, r.accept, what);
    end else begin
      expect_accept(env, r, IRQ_HEAD, load, 0, rise, 3, what);
      expect_squashed(env, load, r.accept, what);
    end
  endtask

  // The report that settles the fault comes in the first hold cycle, so the decision would fall in the hold
  task settle_in_hold(avc_env env);
    avc_instr load = manual_mem(FU_LOAD, MEM_UNIT, EEW_8, 256);
    avc_instr user = avc_instr::arith(FU_MAC, EEW_32, 8);
    avc_irq_rec r;
    int rise;
    string what = "fault at 40 settled in the first hold cycle";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    void'(send(env, load));
    void'(send(env, user));
    wait_resolved(env, load);
    env.wait_dispatched(user);
    env.wait_cycles(3);
    env.lsu.inject(load, avc_instr::xlate_fault(40, CAUSE_LOAD_ACCESS, 64'h4000));
    env.lsu.inject(load, avc_instr::xlate_range(0, 31));
    wait_grants(env, load, 8'b1, what);
    env.wait_cycles(2);
    rise = raise(env);
    env.wait_cycles(1);
    env.lsu.inject(load, avc_instr::xlate_range(32, 39));
    wait_accept(env, what, 40, r);
    env.wait_idle();
    if (r == null) return;
    expect_true(env, report_cycle(load, 1'b0, 32) == rise + 1,
                $sformatf("%s: scenario missed, settling report in %0d, rise in %0d", what,
                          report_cycle(load, 1'b0, 32), rise));
    expect_accept(env, r, IRQ_STOP, load, 32, rise, 3, what);
    expect_stopped(env, load, 32, r.accept, what);
    expect_squashed(env, user, r.accept, what);
    expect_true(env, load.event_cycle < 0, $sformatf("%s: event in %0d for the load", what, load.event_cycle));
  endtask

  // Settled one cycle before the rise: either the trap is decided first and the request waits for
  // the record, or the request starts first and stops the load; the model checks the cycle of each
  task settle_before(avc_env env);
    avc_instr load = manual_mem(FU_LOAD, MEM_UNIT, EEW_16, 128);
    avc_irq_rec r;
    int rise;
    string what = "fault at 70 settled one cycle before the rise";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    load.cpl_wait = 8;
    void'(send(env, load));
    wait_resolved(env, load);
    env.wait_cycles(3);
    env.lsu.inject(load, avc_instr::xlate_fault(70, CAUSE_LOAD_PAGE, 64'h7000));
    env.lsu.inject(load, avc_instr::xlate_range(0, 47));
    wait_grants(env, load, 8'b111, what);
    env.wait_cycles(2);
    env.lsu.inject(load, avc_instr::xlate_range(48, 69));
    env.wait_cycles(1);
    rise = raise(env);
    wait_accept(env, what, 80, r);
    env.wait_idle();
    if (r == null) return;
    if (load.event_cycle >= 0) begin
      trap_first++;
      expect_record(env, load, RET_TRAPPED, 70, 128, what);
      expect_true(env, r.accept == load.ret_cycle + 3 && r.point_case == IRQ_IDLE,
                  $sformatf("%s: trap decided in %0d, %s, record in %0d", what, load.event_cycle - 1, r.describe(),
                            load.ret_cycle));
      figures.push_back($sformatf("%s: trap decided in the rise cycle %0d, accept %0d cycles after the record",
                                  what, load.event_cycle - 1, r.accept - load.ret_cycle));
    end else begin
      irq_first++;
      expect_accept(env, r, IRQ_STOP, load, r.stop, rise, 3, what);
      expect_true(env, r.stop == 48 || r.stop == 64, $sformatf("%s: stop %0d", what, r.stop));
      expect_stopped(env, load, r.stop, r.accept, what);
    end
  endtask

  // A trap decided before the load is resolved, then flushed: the request waits until the kill
  task flushed_trap(avc_env env);
    avc_instr older = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_instr load = manual_mem(FU_LOAD, MEM_UNIT, EEW_32, 16);
    avc_instr user = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_irq_rec r;
    int rise;
    int kill;
    string what = "trap outstanding on an unresolved load, then flushed";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    void'(send(env, older));
    void'(send(env, load));
    void'(send(env, user));
    env.scalar.branch(load.stag);
    env.wait_dispatched(user);
    env.wait_cycles(3);
    env.lsu.inject(load, avc_instr::xlate_fault(0, CAUSE_LOAD_PAGE, 64'h0));
    wait_event(env, load, what);
    env.wait_cycles(2);
    rise = raise(env);
    env.wait_cycles(6);
    flush_tag = older.stag;
    flush_at = env.cycle + 1;
    wait_accept(env, what, 40, r);
    flush_at = -1;
    env.wait_idle();
    if (r == null) return;
    kill = load.kill_cycle;
    expect_true(env, load.squashed && !load.retired, $sformatf("%s: load not flushed", what));
    expect_true(env, r.accept == kill + 4 && r.point_case != IRQ_STOP,
                $sformatf("%s: %s in %0d, load killed in %0d", what, r.describe(), r.accept, kill));
    latency_max = max2(latency_max, r.accept - rise);
    figures.push_back($sformatf("%s: accept %0d cycles after the rise, 4 after the kill", what, r.accept - rise));
  endtask

  virtual task run(avc_env env);
    settle_at_start(env, 1'b1);
    settle_at_start(env, 1'b0);
    settle_in_hold(env);
    settle_before(env);
    flushed_trap(env);
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    figures.push_back($sformatf("fault settled before the rise: trap first %0d, request first %0d", trap_first,
                                irq_first));
    super.final_check(env);
  endfunction
endclass

// Flushes in the start cycle, in each hold cycle and in the accept cycle
class avc_irq_with_flush_test extends avc_irq_base;
  `avc_register_test(avc_irq_with_flush_test, "irq_with_flush")

  // A written single-group entry, a branch point, then two unresolved entries; offset is the flush
  // cycle minus the rise. A flush never cancels the request. Without a written entry the point is the
  // head, which becomes idle when the flush has emptied the table by the accept, and a request that
  // finds no retirement since the last accept that was not idle waits until the flush empties the table.
  task flush_case(avc_env env, int offset, bit kills, bit written, avc_irq_case_e kind, int latency);
    avc_instr writer = avc_instr::arith(FU_MAC, EEW_32, 8);
    avc_instr first = avc_instr::arith(FU_ALU, EEW_32, 16);
    avc_instr second = avc_instr::arith(FU_PERM, EEW_16, 16);
    avc_irq_rec r;
    int rise;
    logic [NUM_ENTRIES-1:0] mask;
    string what = $sformatf("flush in T+%0d that %s%s", offset, kills ? "kills" : "kills nothing",
                            written ? "" : ", nothing written");
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    writer.cpl_wait = 30;
    if (written) begin
      void'(send(env, writer));
      wait_grants(env, writer, 8'b1, what);
    end
    void'(send(env, first));
    void'(send(env, second));
    env.scalar.branch(first.stag);
    env.wait_dispatched(second);
    env.wait_cycles(2);
    rise = raise(env);
    flush_tag = kills ? stag_add(first.stag, -1) : second.stag;
    if (offset == 0) env.scalar.flush(flush_tag);
    else flush_at = rise + offset;
    wait_accept(env, what, 40, r);
    flush_at = -1;
    env.scalar.branch_done();
    env.wait_idle();
    if (r == null) return;

    expect_accept(env, r, kind, kind == IRQ_AFTER ? writer : (kind == IRQ_HEAD ? first : null), 0, rise, latency,
                  what);
    expect_true(env, r.cancel < 0 && cancelled.size() == 0, $sformatf("%s: a flush cancelled a request", what));
    if (kills && offset < 3) begin
      expect_squashed(env, first, rise + offset, what);
      expect_squashed(env, second, rise + offset, what);
      expect_true(env, kill_index(r.accept + 1) < 0,
                  $sformatf("%s: kill broadcast after the accept of %0d, which found the table flushed", what,
                            r.accept));
    end else begin
      expect_squashed(env, first, r.accept, what);
      expect_squashed(env, second, r.accept, what);
      mask = NUM_ENTRIES'(1) << first.tag | NUM_ENTRIES'(1) << second.tag;
      expect_true(env, kill_index(r.accept + 1) >= 0 && kill_masks[kill_index(r.accept + 1)] == mask &&
                  kill_index(r.accept + 2) < 0,
                  $sformatf("%s: one kill broadcast with mask %b after the accept of %0d", what, mask, r.accept));
      if (offset == 3 && kills)
        expect_true(env, r.merged_flush, $sformatf("%s: scenario missed, the flush did not meet the accept", what));
    end
    if (written) expect_survived(env, writer, what);
  endtask

  virtual task run(avc_env env);
    flush_case(env, 1, 1'b1, 1'b1, IRQ_AFTER, 3);
    flush_case(env, 2, 1'b1, 1'b1, IRQ_AFTER, 3);
    flush_case(env, 1, 1'b0, 1'b1, IRQ_AFTER, 3);
    flush_case(env, 2, 1'b0, 1'b1, IRQ_AFTER, 3);
    flush_case(env, 0, 1'b1, 1'b1, IRQ_AFTER, 3);
    flush_case(env, 3, 1'b1, 1'b1, IRQ_AFTER, 3);

    // The writer retired after the last accept, so the next three start at the rise
    flush_case(env, 2, 1'b1, 1'b0, IRQ_IDLE, 3);
    flush_case(env, 1, 1'b1, 1'b0, IRQ_IDLE, 3);
    flush_case(env, 3, 1'b1, 1'b0, IRQ_HEAD, 3);

    // Nothing retired since that head accept: the start waits for the flush of T+1 to empty the table
    flush_case(env, 1, 1'b1, 1'b0, IRQ_IDLE, 5);
    env.wait_idle();
  endtask
endclass

// An LMUL=8 vmacc with groups 0 to 2 granted and group 2 outstanding at the accept
class avc_irq_vmacc_stop_test extends avc_irq_base;
  `avc_register_test(avc_irq_vmacc_stop_test, "irq_vmacc_stop")

  int copy_waits;

  // With resume, the copy at vstart S comes while the stopped vmacc owes groups from the reserved slot
  task vmacc_case(avc_env env, eew_e eew, int granted, bit resume = 1'b0);
    int elems = elems_per_group(eew);
    avc_instr mac = ordered(FU_MAC, eew, 8 * elems);
    avc_instr younger = avc_instr::arith(FU_ALU, EEW_32, 8);
    logic [5:0] flags[$];
    logic [5:0] expected = '0;
    logic [MAX_GROUPS-1:0] mask = '0;
    int stop = granted * elems;
    avc_dir_record record;
    avc_irq_rec r;
    int rise;
    string what = $sformatf("LMUL=8 vmacc eew %0d with groups 0 to %0d granted", 8 << int'(eew), granted - 1);
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    mac.flag_fp = 1'b1;
    mac.hold_from = granted;
    mac.cpl_wait = 20;
    for (int k = 0; k < MAX_GROUPS; k++) begin
      flags.push_back(6'(2 << (k % 5)) | 6'(k == granted - 1));
      mac.cpl_order.push_back(k);
      if (k < granted) begin
        expected |= flags[k];
        mask[k] = 1'b1;
      end
    end
    mac.cpl_flags = flags;
    younger.hold_requests = 1'b1;
    env.scalar.resume = resume;
    env.scalar.resume_wait = 1'b0;
    record = send(env, mac);
    void'(send(env, younger));
    wait_grants(env, mac, mask, what);
    env.wait_dispatched(younger);
    rise = raise(env);
    env.wait_cycles(1);
    mac.hold_from = NEVER;
    wait_accept(env, what, 40, r);
    env.wait_idle();
    env.scalar.resume = 1'b0;
    if (r == null) return;
    if (resume) begin
      avc_instr copy = mac.refetch;
      int cycles[$];
      int limits[$];
      int first = NEVER;
      expect_true(env, copy != null && copy.vstart == stop && copy.dispatched && copy.disp_cycle < mac.ret_cycle - 1,
                  $sformatf("%s: scenario missed, resumed copy dispatched in %0d, vmacc record in %0d", what,
                            copy != null ? copy.disp_cycle : -1, mac.ret_cycle));
      if (copy != null) begin
        for (int k = 0; k < MAX_GROUPS; k++) begin
          cycles.delete();
          grants_of(copy, k, cycles, limits);
          foreach (cycles[i]) first = min2(first, cycles[i]);
        end
        expect_true(env, first >= mac.ret_cycle, $sformatf("%s: resumed copy granted in %0d, vmacc record in %0d",
                                                          what, first, mac.ret_cycle));
        expect_survived(env, copy, what);
        figures.push_back($sformatf("%s: resumed copy at vstart %0d dispatched %0d cycles before the record, first granted %0d cycles after it",
                                    what, stop, mac.ret_cycle - copy.disp_cycle, first - mac.ret_cycle));
      end
    end
    expect_accept(env, r, IRQ_STOP, mac, stop, rise, 3, what);
    expect_stopped(env, mac, stop, r.accept, what);
    expect_withdrawn(env, mac, stop, r.accept, what);
    expect_squashed(env, younger, r.accept, what);
    expect_true(env, record.cpl[granted - 1] > r.accept,
                $sformatf("%s: scenario missed, group %0d completed in %0d before the accept", what, granted - 1,
                          record.cpl[granted - 1]));
    expect_true(env, requested_any(mac, rise + 1, r.accept, granted),
                $sformatf("%s: scenario missed, group %0d not requested in the hold", what, granted));
    expect_true(env, mac.ret.fflags == expected[5:1] && mac.ret.vxsat == expected[0],
                $sformatf("%s: record fflags %b vxsat %b, expected %b %b from groups 0 to %0d", what, mac.ret.fflags,
                          mac.ret.vxsat, expected[5:1], expected[0], granted - 1));
  endtask

  virtual task run(avc_env env);
    vmacc_case(env, EEW_32, 3);
    vmacc_case(env, EEW_64, 3);
    vmacc_case(env, EEW_16, urange(1, 7));
    vmacc_case(env, EEW_32, 3, 1'b1);
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    expect_true(env, env.model.irq_reserved_waits > 0, "no request waited behind the stopped vmacc in the reserved slot");
    super.final_check(env);
  endfunction
endclass

// A load with a decided fault at 40 and groups 0 and 1 granted: the request waits for the trap
class avc_irq_load_trap_first_test extends avc_irq_base;
  `avc_register_test(avc_irq_load_trap_first_test, "irq_load_trap_first")

  task trap_case(avc_env env, bit with_younger);
    avc_instr load = manual_mem(FU_LOAD, MEM_UNIT, EEW_8, 256);
    avc_instr user = avc_instr::arith(FU_ALU, EEW_32, 8);
    int cycles[$];
    int limits[$];
    avc_irq_rec r;
    int rise;
    string what = $sformatf("load with a decided fault at 40%s", with_younger ? " and a younger entry" : "");
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    load.cpl_wait = 15;
    void'(send(env, load));
    if (with_younger) void'(send(env, user));
    wait_resolved(env, load);
    env.wait_cycles(3);
    env.lsu.inject(load, avc_instr::xlate_range(0, 39));
    wait_grants(env, load, 8'b1, what);
    env.lsu.inject(load, avc_instr::xlate_fault(40, CAUSE_LOAD_PAGE, 64'h40));
    wait_event(env, load, what);
    wait_grants(env, load, 8'b11, what);
    rise = raise(env);
    wait_accept(env, what, 200, r);
    env.wait_idle();
    if (r == null) return;
    expect_event(env, load, ANS_TRAP, 40, 256, CAUSE_LOAD_PAGE, 64'h40, what);
    expect_record(env, load, RET_TRAPPED, 40, 256, what);
    grants_of(load, 1, cycles, limits);
    expect_true(env, cycles.size() == 1 && limits[0] == 40 && cycles[0] < rise,
                $sformatf("%s: scenario missed, group 1 granted %0d times before the rise of %0d", what,
                          cycles.size(), rise));
    expect_true(env, !(r.seen.stag == load.stag && r.seen.vstart == 64),
                $sformatf("%s: accept with vstart 64 for the trapped load", what));
    expect_true(env, r.accept == load.ret_cycle + 3 && r.point_case == IRQ_IDLE,
                $sformatf("%s: %s accepted in %0d, record of the load in %0d", what, r.describe(), r.accept,
                          load.ret_cycle));
    if (with_younger) expect_squashed(env, user, load.event_cycle - 1, what);
    latency_max = max2(latency_max, r.accept - rise);
    figures.push_back($sformatf("%s: accept %0d cycles after the rise, 3 after the trap record", what,
                                r.accept - rise));
  endtask

  virtual task run(avc_env env);
    trap_case(env, 1'b0);
    trap_case(env, 1'b1);
    env.wait_idle();
  endtask
endclass

// A reduction as the youngest written entry, then an unresolved branch and a vadd
class avc_irq_reduction_after_test extends avc_irq_base;
  `avc_register_test(avc_irq_reduction_after_test, "irq_reduction_after")

  task after_case(avc_env env, eew_e eew, int vl);
    avc_instr older = avc_instr::arith(FU_ALU, EEW_32, 16);
    avc_instr sum = reduction(eew, vl);
    avc_instr vadd = avc_instr::arith(FU_ALU, EEW_32, 32);
    avc_irq_rec r;
    int rise;
    string what = $sformatf("reduction eew %0d vl %0d before an unresolved branch and a vadd", 8 << int'(eew), vl);
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    sum.cpl_wait = 10;
    void'(send(env, older));
    void'(send(env, sum));
    void'(send(env, vadd));
    env.scalar.branch(vadd.stag);
    wait_grants(env, sum, 8'b1, what);
    env.wait_dispatched(vadd);
    env.wait_cycles(3);
    rise = raise(env);
    wait_accept(env, what, 40, r);
    env.wait_idle();
    if (r == null) return;
    expect_accept(env, r, IRQ_AFTER, sum, 0, rise, 3, what);
    expect_survived(env, older, what);
    expect_survived(env, sum, what);
    expect_squashed(env, vadd, r.accept, what);
    expect_true(env, grant_total(vadd) == 0, $sformatf("%s: unresolved vadd granted", what));
    expect_true(env, !env.scalar.branch_valid, $sformatf("%s: branch point kept past the interrupt", what));
  endtask

  virtual task run(avc_env env);
    after_case(env, EEW_32, 64);
    after_case(env, EEW_8, 256);
    after_case(env, EEW_64, 3);
    env.wait_idle();
  endtask
endclass

// vcompress.vm and viota.m with groups granted are never stopped mid-instruction
class avc_irq_no_stop_test extends avc_irq_base;
  `avc_register_test(avc_irq_no_stop_test, "irq_no_stop")

  task no_stop_case(avc_env env, op_class_e cls, eew_e eew, int vl, int granted, bit younger_writer);
    avc_instr instr = ordered(cls, eew, vl);
    avc_instr writer = avc_instr::arith(FU_MAC, EEW_64, 4);
    avc_instr tail = avc_instr::arith(FU_ALU, EEW_8, 32);
    logic [MAX_GROUPS-1:0] mask = '0;
    avc_irq_rec r;
    int rise;
    string what = $sformatf("%s eew %0d vl %0d with %0d groups granted%s", cls == FU_PERM ? "vcompress.vm" : "viota.m",
                            8 << int'(eew), vl, granted, younger_writer ? " and a younger writer" : "");
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    instr.no_stop = 1'b1;
    instr.cpl_wait = 5;
    if (granted == 0) instr.hold_requests = 1'b1;
    else instr.hold_from = granted;
    for (int k = 0; k < granted; k++) mask[k] = 1'b1;
    tail.hold_requests = 1'b1;
    void'(send(env, instr));
    if (younger_writer) void'(send(env, writer));
    void'(send(env, tail));
    if (granted > 0) wait_grants(env, instr, mask, what);
    if (younger_writer) wait_grants(env, writer, 8'b1, what);
    env.wait_dispatched(tail);
    env.wait_cycles(2);
    rise = raise(env);
    wait_accept(env, what, 40, r);
    instr.hold_from = NEVER;
    env.wait_idle();
    if (r == null) return;
    expect_squashed(env, tail, r.accept, what);
    if (granted == 0) begin
      expect_accept(env, r, IRQ_HEAD, instr, 0, rise, 3, what);
      expect_squashed(env, instr, r.accept, what);
      return;
    end
    expect_accept(env, r, IRQ_AFTER, younger_writer ? writer : instr, 0, rise, 3, what);
    expect_survived(env, instr, what);
    if (younger_writer) expect_survived(env, writer, what);
  endtask

  virtual task run(avc_env env);
    no_stop_case(env, FU_PERM, EEW_32, 64, 3, 1'b0);
    no_stop_case(env, FU_ALU, EEW_16, 64, 2, 1'b0);
    no_stop_case(env, FU_ALU, EEW_8, 128, 1, 1'b1);
    no_stop_case(env, FU_PERM, EEW_16, 100, 0, 1'b0);
    env.wait_idle();
  endtask
endclass

// Stores with part of their elements released as the point
class avc_irq_store_point_test extends avc_irq_base;
  `avc_register_test(avc_irq_store_point_test, "irq_store_point")

  // released is the element limit the clears allow; hold_from holds the data groups from that position
  task store_case(avc_env env, eew_e eew, int vl, int vstart, int released, int hold_from);
    avc_instr store = manual_mem(FU_STORE, MEM_UNIT, eew, vl, vstart);
    avc_instr user = avc_instr::arith(FU_ALU, EEW_32, 8);
    int elems = elems_per_group(eew);
    avc_irq_rec r;
    int rise;
    string what = $sformatf("store eew %0d vl %0d vstart %0d released to %0d, data held from group position %0d",
                            8 << int'(eew), vl, vstart, released, hold_from);
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    user.hold_requests = 1'b1;
    store.hold_from = hold_from;
    store.cpl_wait = 10;
    void'(send(env, store));
    void'(send(env, user));
    wait_resolved(env, store);
    env.wait_dispatched(user);
    env.wait_cycles(3);
    env.lsu.inject(store, avc_instr::xlate_range(vstart, released - 1));
    wait_release(env, store, released, what);
    env.wait_cycles(2);
    rise = raise(env);
    wait_accept(env, what, 40, r);
    store.hold_from = NEVER;
    env.wait_idle();
    if (r == null) return;
    expect_squashed(env, user, r.accept, what);
    if (released >= store.evl) begin
      expect_accept(env, r, IRQ_AFTER, store, 0, rise, 3, what);
      expect_survived(env, store, what);
      return;
    end
    expect_accept(env, r, IRQ_STOP, store, released, rise, 3, what);
    expect_stopped(env, store, released, r.accept, what);
    expect_withdrawn(env, store, released, r.accept, what);
    for (int k = 0; k < MAX_GROUPS; k++) begin
      int cycles[$];
      int limits[$];
      if (!store.group_mask[k] || k * elems >= released) continue;
      grants_of(store, k, cycles, limits);
      expect_true(env, cycles.size() == 1, $sformatf("%s: group %0d below the stop granted %0d times", what, k,
                                                    cycles.size()));
    end
  endtask

  virtual task run(avc_env env);
    store_case(env, EEW_8, 256, 0, 100, NEVER);
    store_case(env, EEW_8, 256, 0, 100, 2);
    store_case(env, EEW_16, 100, 10, 50, 1);
    store_case(env, EEW_32, 40, 0, 40, 0);
    env.wait_idle();
  endtask
endclass

// Segment accesses as the point, with the stop at an element group boundary
class avc_irq_segment_point_test extends avc_irq_base;
  `avc_register_test(avc_irq_segment_point_test, "irq_segment_point")

  // Tracked groups in order, held from position hold_from, elements below cleared translated
  task segment_case(avc_env env, op_class_e cls, eew_e eew, int vl, int nf, int cleared, int hold_from,
                    logic [MAX_GROUPS-1:0] mask, int stop);
    avc_instr access = manual_mem(cls, MEM_UNIT, eew, vl, 0, nf);
    avc_instr user = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_irq_rec r;
    int rise;
    string what = $sformatf("segment %s eew %0d vl %0d nf %0d cleared below %0d", cls == FU_LOAD ? "load" : "store",
                            8 << int'(eew), vl, nf, cleared);
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    user.hold_requests = 1'b1;
    access.hold_from = hold_from;
    access.cpl_wait = 8;
    void'(send(env, access));
    void'(send(env, user));
    wait_resolved(env, access);
    env.wait_dispatched(user);
    env.wait_cycles(3);
    env.lsu.inject(access, avc_instr::xlate_range(0, cleared - 1));
    if (cls == FU_LOAD) wait_grants(env, access, mask, what);
    else wait_release(env, access, cleared, what);
    env.wait_cycles(2);
    rise = raise(env);
    wait_accept(env, what, 40, r);
    access.hold_from = NEVER;
    env.wait_idle();
    if (r == null) return;
    expect_accept(env, r, IRQ_STOP, access, stop, rise, 3, what);
    expect_stopped(env, access, stop, r.accept, what);
    expect_withdrawn(env, access, stop, r.accept, what);
    expect_squashed(env, user, r.accept, what);

    // Every field of the element groups below the stop is granted, before or after the accept
    for (int k = 0; k < MAX_GROUPS; k++) begin
      int cycles[$];
      int limits[$];
      if (!access.group_mask[k] || (k / nf) * elems_per_group(eew) >= stop) continue;
      grants_of(access, k, cycles, limits);
      expect_true(env, cycles.size() == 1, $sformatf("%s: group %0d below the stop granted %0d times", what, k,
                                                    cycles.size()));
    end
  endtask

  virtual task run(avc_env env);
    segment_case(env, FU_LOAD, EEW_32, 32, 2, 12, NEVER, 8'b11, 8);
    segment_case(env, FU_LOAD, EEW_32, 32, 2, 16, 3, 8'b111, 16);
    segment_case(env, FU_LOAD, EEW_16, 32, 4, 20, NEVER, 8'b1111, 16);
    segment_case(env, FU_STORE, EEW_64, 8, 4, 6, NEVER, '0, 6);
    env.wait_idle();
  endtask
endclass

// Reset with the level high, in a hold cycle, and after an accept
class avc_irq_reset_test extends avc_irq_base;
  `avc_register_test(avc_irq_reset_test, "irq_reset")

  virtual task run(avc_env env);
    avc_irq_rec r;
    int rise;
    int first;
    string what;

    // High through the reset: armed in the first cycle after it
    what = "level high through a reset";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_cycles(5);
    void'(raise(env));
    env.wait_cycles(1);
    env.assert_reset(3);
    env.wait_cycles(1);
    while (env.reset_left > 0) env.wait_cycles(1);
    first = env.cycle;
    wait_accept(env, what, 20, r);
    expect_accept(env, r, IRQ_IDLE, null, 0, first, 3, what);

    // Reset in the first hold cycle with traffic: the request is gone, the level starts a new one
    what = "reset in a hold cycle";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    for (int i = 0; i < 6; i++) env.scalar.push(avc_instr::arith(FU_ALU, EEW_32, 32));
    env.wait_cycles(8);
    void'(raise(env));
    env.wait_cycles(1);
    env.assert_reset(2);
    env.wait_cycles(1);
    while (env.reset_left > 0) env.wait_cycles(1);
    first = env.cycle;
    wait_accept(env, what, 20, r);
    if (r != null) begin
      expect_true(env, r.accept == first + 3 && r.point_case inside {IRQ_IDLE, IRQ_HEAD},
                  $sformatf("%s: %s in %0d, first cycle after reset %0d", what, r.describe(), r.accept, first));
      figures.push_back($sformatf("%s: %s accept 3 cycles after the reset", what, r.point_case.name()));
    end

    // Reset right after an accept: nothing follows
    what = "reset after an accept";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    rise = raise(env);
    env.wait_cycles(4);
    env.assert_reset(2);
    wait_accept(env, what, 20, r);
    expect_accept(env, r, IRQ_IDLE, null, 0, rise, 3, what);
    expect_quiet(env, 20, what);
    env.wait_idle();
  endtask
endclass

// The horizon is forgotten at the accept: new instructions under the old horizon wait for a new one
class avc_irq_horizon_forget_test extends avc_irq_base;
  `avc_register_test(avc_irq_horizon_forget_test, "irq_horizon_forget")

  virtual function void configure(avc_env env);
    super.configure(env);
    env.scalar.resolve_auto = 1'b0;
  endfunction

  // The point is the head when nothing is written, else a written single-group entry before them
  task forget_case(avc_env env, bit written);
    avc_instr writer = avc_instr::arith(FU_MAC, EEW_32, 8);
    avc_instr first = avc_instr::arith(FU_ALU, EEW_32, 16);
    avc_instr second = avc_instr::arith(FU_PERM, EEW_16, 16);
    avc_instr again = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_instr later = avc_instr::arith(FU_MAC, EEW_16, 16);
    avc_irq_rec r;
    int rise;
    int resolve_cycle;
    int cycles[$];
    int limits[$];
    int waited;
    int covered;
    string what = $sformatf("tags after the %s reused under the old horizon", written ? "written entry" : "head");
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    writer.cpl_wait = 20;
    first.hold_requests = 1'b1;
    second.hold_requests = 1'b1;
    if (written) void'(send(env, writer));
    void'(send(env, first));
    void'(send(env, second));
    env.wait_dispatched(second);
    env.scalar.resolve_to(second.stag);
    if (written) wait_grants(env, writer, 8'b1, what);
    env.wait_cycles(3);
    covered = env.model.irq_covered_dispatches;
    rise = raise(env);
    wait_accept(env, what, 40, r);
    if (r == null) return;

    // The scalar core gives the tags of the killed entries again
    void'(send(env, again));
    void'(send(env, later));
    env.wait_dispatched(later);
    env.wait_cycles(12);
    resolve_cycle = env.cycle;
    env.scalar.resolve_to(later.stag);
    env.wait_idle();
    expect_accept(env, r, written ? IRQ_AFTER : IRQ_HEAD, written ? writer : first, 0, rise, 3, what);
    expect_squashed(env, first, r.accept, what);
    expect_squashed(env, second, r.accept, what);
    expect_true(env, again.stag == first.stag && later.stag == second.stag,
                $sformatf("%s: scenario missed, new tags %0d and %0d, killed %0d and %0d", what, again.stag, later.stag,
                          first.stag, second.stag));
    expect_true(env, env.model.irq_covered_dispatches >= covered + 2,
                $sformatf("%s: scenario missed, the model saw no dispatch under the dropped horizon", what));
    for (int c = later.disp_cycle + 1; c < resolve_cycle; c++) if (requested(again, c) && requested(later, c)) waited++;
    expect_true(env, waited >= 4, $sformatf("%s: scenario missed, new instructions requested in only %0d cycles", what,
                                            waited));
    grants_of(again, 0, cycles, limits);
    expect_true(env, cycles.size() == 1 && cycles[0] > resolve_cycle,
                $sformatf("%s: new instruction granted %0d times, first in %0d, horizon presented in %0d", what,
                          cycles.size(), cycles.size() > 0 ? cycles[0] : -1, resolve_cycle));
    expect_survived(env, again, what);
    expect_survived(env, later, what);
  endtask

  // A retirement after reset comes first, so that a request with nothing written kills the resolved head
  virtual task run(avc_env env);
    avc_instr warm = avc_instr::arith(FU_ALU, EEW_32, 8);
    void'(send(env, warm));
    env.wait_dispatched(warm);
    env.scalar.resolve_to(warm.stag);
    env.wait_retired(warm);
    forget_case(env, 1'b0);
    forget_case(env, 1'b1);
    env.wait_idle();
  endtask
endclass

// Random traffic with interrupts, traps, trims and flushes
class avc_irq_random_mix_test extends avc_test;
  `avc_register_test(avc_irq_random_mix_test, "irq_random_mix")

  virtual function void configure(avc_env env);
    env.knobs.num_instrs = 6000;
    env.knobs.fault_pct = urange(8, 20);
    env.knobs.fault_start_pct = 20;
    env.knobs.fault_lower_late_pct = 20;
    env.knobs.stop_above_pct = 50;
    env.knobs.flush_pct = urange(3, 10);
    env.knobs.flush_taken_pct = 60;
    env.knobs.branch_delay_max = urange(5, 30);
    env.knobs.junk_pct = 30;
    env.knobs.resume_wait_pct = 30;
    env.knobs.disp_gap_pct = min2(int'(env.knobs.disp_gap_pct), 20);
    env.knobs.irq_pct = urange(10, 40);
    env.knobs.irq_gap_min = 10;
    env.knobs.irq_gap_max = urange(40, 150);
    env.knobs.irq_busy_pct = 50;
    env.knobs.irq_busy_min = urange(2, 8);
    env.knobs.irq_drop_pct = 2;
    env.knobs.irq_linger_max = 4;
    env.knobs.progress_every = 2000;
    $display("interrupts: %0d%% a cycle after a gap of up to %0d, busy placement %0d%% with %0d in flight; faults %0d%%, branch points %0d%%",
             env.knobs.irq_pct, env.knobs.irq_gap_max, env.knobs.irq_busy_pct, env.knobs.irq_busy_min,
             env.knobs.fault_pct, env.knobs.flush_pct);
  endfunction

  virtual function void final_check(avc_env env);
    avc_trap_model m = env.model;
    int accepts = m.irq_case_count[IRQ_STOP] + m.irq_case_count[IRQ_AFTER] + m.irq_case_count[IRQ_HEAD] +
        m.irq_case_count[IRQ_IDLE];
    $display("figure: %0d accepts (stop %0d, after %0d, head %0d, idle %0d), %0d cancelled, %0d kills, %0d traps, %0d trims, %0d flush kills, longest rise to accept %0d cycles",
             accepts, m.irq_case_count[IRQ_STOP], m.irq_case_count[IRQ_AFTER], m.irq_case_count[IRQ_HEAD],
             m.irq_case_count[IRQ_IDLE], m.irq_cancels, m.irq_kill_count, m.trap_count, m.trim_count,
             m.flush_kill_count, m.irq_max_latency);
    env.sb.check(accepts >= 50, $sformatf("only %0d interrupt accepts", accepts));
    env.sb.check(m.irq_case_count[IRQ_STOP] > 0 && m.irq_case_count[IRQ_AFTER] > 0 && m.irq_case_count[IRQ_HEAD] > 0,
                 "not every point case was accepted");
    env.sb.check(m.trap_count + m.trim_count >= 5 && m.flush_kill_count >= 5,
                 $sformatf("only %0d traps and trims and %0d flush kills beside the interrupts",
                           m.trap_count + m.trim_count, m.flush_kill_count));
  endfunction
endclass

// Accept latency behind arithmetic that is neither a reduction nor a memory access
class avc_irq_latency_test extends avc_test;
  `avc_register_test(avc_irq_latency_test, "irq_latency")

  localparam int REQUIREMENT = 12;

  // The figure counts from the rise, or from the first cycle after it in which the oldest entry is resolved.
  // The random horizon can leave the oldest entry unresolved for tens of cycles, and the scalar core's commit
  // point never waits on such an entry, so those cycles are outside the requirement.
  function int worst_of(avc_irq_rec r);
    return r == null ? -1 : r.accept - r.behind;
  endfunction

  virtual function void configure(avc_env env);
    env.knobs.num_instrs = 4000;
    env.knobs.weight_load = 0;
    env.knobs.weight_store = 0;
    env.knobs.no_stop_off = 1'b1;
    env.knobs.irq_pct = 25;
    env.knobs.irq_gap_min = 2;
    env.knobs.irq_gap_max = 30;
    env.knobs.irq_busy_pct = 70;
    env.knobs.irq_busy_min = urange(2, 10);
    env.knobs.irq_linger_max = 3;
  endfunction

  virtual function void final_check(avc_env env);
    avc_trap_model m = env.model;
    int accepts = 0;
    int plain = 0;
    int worst = -1;
    int stopped_worst = -1;
    int stopped = 0;
    int unresolved_worst = -1;
    int unresolved = 0;
    int take;
    avc_irq_rec slowest;
    foreach (m.irqs[i]) begin
      avc_irq_rec r = m.irqs[i];
      if (r.accept < 0) continue;
      accepts++;
      if (!r.plain) continue;
      plain++;

      // Sort by what the request waited for
      if (r.waited_stopped > 0) begin
        stopped++;
        stopped_worst = max2(stopped_worst, worst_of(r));
      end
      if (r.behind > r.rise) begin
        unresolved++;
        unresolved_worst = max2(unresolved_worst, r.latency);
      end
      if (slowest == null || worst_of(r) > worst_of(slowest)) slowest = r;
    end
    $display("figure: interrupt accept behind resolved plain arithmetic: max %0d cycles from the rise of i_irq_pending or the oldest entry's resolution, whichever is later, over %0d accepts, requirement %0d",
             worst_of(slowest), plain, REQUIREMENT);
    $display("figure: %0d of these accepts were raised while the entry stopped by the accept before was outstanding, and took at most %0d cycles",
             stopped, stopped_worst);
    $display("figure: %0d of these accepts were raised while the oldest entry was unresolved and are counted from its resolution; from the rise they took at most %0d cycles",
             unresolved, unresolved_worst);
    if (slowest != null)
      $display("interrupts: slowest request %s, %s, counted from %0d", slowest.describe(),
               slowest.wait_text(), slowest.behind);
    $display("figure: %s", m.irq_take_text(take));
    worst = worst_of(slowest);
    env.sb.check(plain >= 100 && plain == accepts,
                 $sformatf("%0d accepts, %0d of them behind plain arithmetic only", accepts, plain));
    env.sb.check(worst >= 3 && worst <= REQUIREMENT,
                 $sformatf("accept %0d cycles after the rise behind resolved arithmetic, requirement %0d", worst,
                           REQUIREMENT));
  endfunction
endclass

// Requests raised while a stopped point waits to retire, which wait for it
class avc_irq_early_test extends avc_irq_latency_test;
  `avc_register_test(avc_irq_early_test, "irq_early")

  virtual function void final_check(avc_env env);
    avc_trap_model m = env.model;
    int accepts = 0;
    int waited = 0;
    int longest = 0;
    foreach (m.irqs[i]) begin
      if (m.irqs[i].accept < 0) continue;
      accepts++;
      if (m.irqs[i].waited_stopped > 0) begin
        waited++;
        longest = max2(longest, m.irqs[i].latency);
      end
    end
    $display("interrupts: %0d accepts, %0d of them waited for a stopped point, the longest %0d cycles",
             accepts, waited, longest);
    env.sb.check(accepts >= 100 && waited >= 5,
                 $sformatf("%0d accepts and %0d waits for a stopped point", accepts, waited));
  endfunction
endclass
