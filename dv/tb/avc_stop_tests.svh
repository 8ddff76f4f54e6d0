// Stop-point flags and requests at retirement

// Flags raised in groups below, at and above a trap, trim and interrupt stop
class avc_flags_at_stop_test extends avc_irq_base;
  `avc_register_test(avc_flags_at_stop_test, "flags_at_stop")

  int stores_past_stop;

  // Bits 0 to 2 for a group below the stop and bits 3 to 5 from the stop on, so a record that
  // takes any group at or above the stop shows one of the high bits
  function logic [5:0] group_flags(avc_instr instr, int k, int stop);
    int first = (k / instr.nf) * elems_per_group(instr.eew);
    return first < stop ? 6'(1 << (k % 3)) : 6'(8 << (k % 3));
  endfunction

  // Completion order and flags for every tracked group, and the record's flags for this stop
  function logic [5:0] plan_flags(avc_instr instr, int stop);
    logic [5:0] expected = '0;
    instr.flag_fp = 1'b1;
    instr.flag_sat = 1'b1;
    instr.cpl_order.delete();
    instr.cpl_flags.delete();
    for (int k = 0; k < MAX_GROUPS; k++) begin
      if (!instr.group_mask[k]) continue;
      instr.cpl_order.push_back(k);
      instr.cpl_flags.push_back(group_flags(instr, k, stop));
      if ((k / instr.nf) * elems_per_group(instr.eew) < stop) expected |= group_flags(instr, k, stop);
    end
    return expected;
  endfunction

  task wait_completed(avc_env env, avc_instr instr, logic [MAX_GROUPS-1:0] mask, string what);
    avc_dir_record record = probe.find(instr);
    env.wait_dispatched(instr);
    for (int i = 0; i < 300; i++) begin
      bit all = 1'b1;
      for (int k = 0; k < MAX_GROUPS; k++) if (mask[k] && record.cpl[k] == NEVER) all = 1'b0;
      if (all) return;
      env.wait_cycles(1);
    end
    expect_true(env, 1'b0, $sformatf("%s: groups %b never completed for %s", what, mask, instr.describe()));
  endtask

  function void expect_flags(avc_env env, avc_instr instr, logic [5:0] expected, string what);
    expect_true(env, instr.retired && {instr.ret.fflags, instr.ret.vxsat} == expected,
                $sformatf("%s: record fflags %b vxsat %b, expected %b %b from the groups below the stop", what,
                          instr.ret.fflags, instr.ret.vxsat, expected[5:1], expected[0]));
  endfunction

  // Groups at or above the stop that completed before the record
  function int completed_past(avc_instr instr, int stop);
    avc_dir_record record = probe.find(instr);
    int count;
    for (int k = 0; k < MAX_GROUPS; k++)
      if (instr.group_mask[k] && (k / instr.nf) * elems_per_group(instr.eew) >= stop && record.cpl[k] != NEVER)
        count++;
    return count;
  endfunction

  // Store data is granted ahead of translation, so every group completes before the fault settles
  task store_trap_case(avc_env env, mem_mode_e mode, eew_e eew, int vl, int nf, int fault);
    avc_instr store = manual_mem(FU_STORE, mode, eew, vl, 0, nf);
    logic [TVAL_W-1:0] tval = 64'h5000_0000 | TVAL_W'(fault);
    logic [5:0] expected;
    string what = $sformatf("store eew %0d vl %0d nf %0d trapped at %0d", 8 << int'(eew), vl, nf, fault);
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    expected = plan_flags(store, fault);
    void'(send(env, store));
    wait_resolved(env, store);
    wait_completed(env, store, store.group_mask, what);
    env.lsu.inject(store, avc_instr::xlate_fault(fault, CAUSE_STORE_PAGE, tval));
    if (fault > 0) env.lsu.inject(store, avc_instr::xlate_range(0, fault - 1));
    wait_event(env, store, what);
    env.wait_idle();
    expect_event(env, store, ANS_TRAP, fault, vl, CAUSE_STORE_PAGE, tval, what);
    expect_record(env, store, RET_TRAPPED, fault, vl, what);
    expect_flags(env, store, expected, what);
    expect_true(env, completed_past(store, fault) > 0,
                $sformatf("%s: scenario missed, no group at or above the stop completed", what));
    stores_past_stop++;
  endtask

  // Load groups below the fault complete, the group that holds it after the decision
  task load_case(avc_env env, mem_mode_e mode, eew_e eew, int vl, int fault);
    avc_instr load = manual_mem(FU_LOAD, mode, eew, vl);
    logic [TVAL_W-1:0] tval = 64'h6000_0000 | TVAL_W'(fault);
    bit trim = mode == MEM_FOF && fault > 0;
    logic [5:0] expected;
    string what = $sformatf("%s eew %0d vl %0d faulting at %0d", trim ? "fault-only-first load" : "load",
                            8 << int'(eew), vl, fault);
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    expected = plan_flags(load, fault);
    void'(send(env, load));
    wait_resolved(env, load);
    if (fault > 0) env.lsu.inject(load, avc_instr::xlate_range(0, fault - 1));
    env.wait_cycles(urange(2, 6));
    env.lsu.inject(load, avc_instr::xlate_fault(fault, CAUSE_LOAD_PAGE, tval));
    wait_event(env, load, what);
    env.wait_idle();
    if (trim) begin
      expect_event(env, load, ANS_TRIM, 0, fault, '0, '0, what);
      expect_record(env, load, RET_TRIMMED, 0, fault, what);
    end else begin
      expect_event(env, load, ANS_TRAP, fault, vl, CAUSE_LOAD_PAGE, tval, what);
      expect_record(env, load, RET_TRAPPED, fault, vl, what);
    end
    expect_flags(env, load, expected, what);
  endtask

  // A store with every group handed over and its release at S is stopped there by an interrupt
  task store_irq_case(avc_env env, eew_e eew, int vl, int released);
    avc_instr store = manual_mem(FU_STORE, MEM_UNIT, eew, vl);
    avc_instr user = avc_instr::arith(FU_ALU, EEW_32, 8);
    logic [5:0] expected;
    avc_irq_rec r;
    int rise;
    string what = $sformatf("store eew %0d vl %0d interrupted with its release at %0d", 8 << int'(eew), vl,
                            released);
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    expected = plan_flags(store, released);
    user.hold_requests = 1'b1;
    void'(send(env, store));
    void'(send(env, user));
    wait_resolved(env, store);
    wait_completed(env, store, store.group_mask, what);
    env.lsu.inject(store, avc_instr::xlate_range(0, released - 1));
    wait_release(env, store, released, what);
    env.wait_cycles(2);
    rise = raise(env);
    wait_accept(env, what, 60, r);
    env.wait_idle();
    if (r == null) return;
    expect_accept(env, r, IRQ_STOP, store, released, rise, 3, what);
    expect_record(env, store, RET_INTERRUPTED, released, vl, what);
    expect_flags(env, store, expected, what);
    expect_squashed(env, user, r.accept, what);
    expect_true(env, completed_past(store, released) > 0,
                $sformatf("%s: scenario missed, no group at or above the stop completed", what));
    stores_past_stop++;
  endtask

  // An LMUL=8 arithmetic entry stopped after its granted groups, whose last one completes after the accept
  task arith_irq_case(avc_env env, eew_e eew, int granted);
    int elems = elems_per_group(eew);
    avc_instr mac = ordered(FU_MAC, eew, 8 * elems);
    avc_instr user = avc_instr::arith(FU_ALU, EEW_32, 8);
    logic [MAX_GROUPS-1:0] mask = '0;
    logic [5:0] expected;
    avc_irq_rec r;
    int rise;
    string what = $sformatf("LMUL=8 vfmacc eew %0d interrupted after %0d groups", 8 << int'(eew), granted);
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    expected = plan_flags(mac, granted * elems);
    for (int k = 0; k < granted; k++) mask[k] = 1'b1;
    mac.hold_from = granted;
    mac.cpl_wait = 12;
    user.hold_requests = 1'b1;
    void'(send(env, mac));
    void'(send(env, user));
    wait_grants(env, mac, mask, what);
    env.wait_dispatched(user);
    rise = raise(env);
    env.wait_cycles(1);
    mac.hold_from = NEVER;
    wait_accept(env, what, 60, r);
    env.wait_idle();
    if (r == null) return;
    expect_accept(env, r, IRQ_STOP, mac, granted * elems, rise, 3, what);
    expect_stopped(env, mac, granted * elems, r.accept, what);
    expect_flags(env, mac, expected, what);
  endtask

  virtual task run(avc_env env);
    store_trap_case(env, MEM_UNIT, EEW_8, 256, 1, 96);
    store_trap_case(env, MEM_UNIT, EEW_8, 256, 1, urange(97, 127));
    store_trap_case(env, MEM_STRIDED, EEW_16, 100, 1, urange(20, 90));
    store_trap_case(env, MEM_UNIT, EEW_32, 16, 2, 8);
    store_trap_case(env, MEM_INDEXED, EEW_64, 16, 1, 0);
    load_case(env, MEM_UNIT, EEW_8, 256, 64);
    load_case(env, MEM_UNIT, EEW_16, 128, urange(17, 100));
    load_case(env, MEM_FOF, EEW_8, 256, 96);
    load_case(env, MEM_FOF, EEW_32, 64, urange(9, 60));
    load_case(env, MEM_FOF, EEW_16, 64, 0);
    store_irq_case(env, EEW_8, 256, 128);
    store_irq_case(env, EEW_8, 256, urange(33, 200));
    store_irq_case(env, EEW_32, 40, 8);
    arith_irq_case(env, EEW_32, 3);
    arith_irq_case(env, EEW_64, urange(1, 7));
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    expect_true(env, stores_past_stop == 8,
                $sformatf("only %0d of 8 store cases completed a group past the stop", stores_past_stop));
    super.final_check(env);
  endfunction
endclass

// Write requests for an entry in the cycle it retires
class avc_dir_write_retiring_test extends avc_irq_base;
  `avc_register_test(avc_dir_write_retiring_test, "dir_write_retiring")

  // Request injected on one FU port, in one cycle or in every cycle until stopped
  int inject_fu = -1;
  int inject_at = NEVER;
  bit inject_until_stopped;
  write_req_t inject_req;
  int injected_cycles[$];

  virtual function void configure(avc_env env);
    super.configure(env);
    env.knobs.max_cycles = 50000;
    env.model.expect_err_bits[ERR_WRITE_DONE] = 1'b1;
  endfunction

  virtual function void drive(avc_env env, ref avc_in_t in);
    if (inject_fu < 0 || env.cycle < inject_at) return;
    if (!inject_until_stopped && env.cycle != inject_at) return;
    if (in.wr_req_valid[inject_fu] === 1'b1) $fatal(1, "TEST FAILED: FU %0d busy in the injection cycle %0d", inject_fu, env.cycle);
    in.wr_req_valid[inject_fu] = 1'b1;
    in.wr_req[inject_fu] = inject_req;
    injected_cycles.push_back(env.cycle);
  endfunction

  function bit granted_at(int fu, int cycle);
    foreach (grant_cycles[i])
      if (grant_cycles[i] == cycle && grant_tags[i] == inject_req.tag && grant_groups[i] == int'(inject_req.group))
        return 1'b1;
    return 1'b0;
  endfunction

  task wait_completed(avc_env env, avc_instr instr, string what, output int last);
    avc_dir_record record = probe.find(instr);
    last = NEVER;
    for (int i = 0; i < 500; i++) begin
      bit all = 1'b1;
      for (int k = 0; k < MAX_GROUPS; k++) if (instr.group_mask[k] && record.cpl[k] == NEVER) all = 1'b0;
      if (all) begin
        last = -1;
        for (int k = 0; k < MAX_GROUPS; k++) if (instr.group_mask[k]) last = max2(last, record.cpl[k]);
        return;
      end
      env.wait_cycles(1);
    end
    expect_true(env, 1'b0, $sformatf("%s: %s never completed", what, instr.describe()));
  endtask

  // The head of a full table completes; in its retire cycle its FU asks again for a completed group while
  // the next instruction takes its slot
  task full_table_case(avc_env env, int group);
    avc_instr head = ordered(FU_ALU, EEW_32, 32);
    avc_instr fillers[$];
    avc_instr next = avc_instr::arith(FU_MAC, EEW_32, 16);
    int last;
    string what = $sformatf("request for completed group %0d of a full table's head in its retire cycle", group);
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    head.cpl_wait = 40;
    void'(send(env, head));
    for (int i = 0; i < NUM_ENTRIES - 1; i++) begin
      avc_instr filler = avc_instr::arith(i % 2 ? FU_MAC : FU_PERM, EEW_16, 16);
      filler.hold_requests = 1'b1;
      fillers.push_back(filler);
      void'(send(env, filler));
    end
    void'(send(env, next));
    wait_completed(env, head, what, last);
    if (last == NEVER) return;

    // The head retires in the cycle after its last report is registered
    inject_fu = int'(FU_ALU);
    inject_req = '0;
    inject_req.tag = head.tag;
    inject_req.group = GROUP_W'(group);
    inject_at = last + 1;
    inject_until_stopped = 1'b0;
    $assertoff(0, tb.dut.u_write_grant);
    env.wait_cycles(4);
    inject_fu = -1;
    env.wait_cycles(4);
    $asserton(0, tb.dut.u_write_grant);
    foreach (fillers[i]) fillers[i].hold_requests = 1'b0;
    env.wait_idle();

    expect_true(env, head.retired && head.ret_cycle == last + 2 && next.disp_cycle == last + 1 && next.tag == head.tag,
                $sformatf("%s: scenario missed, last report %0d, record %0d, next dispatched %0d with tag %0d, head tag %0d",
                          what, last, head.ret_cycle, next.disp_cycle, next.tag, head.tag));
    expect_true(env, injected_cycles.size() > 0 && injected_cycles[$] == last + 1 && !granted_at(inject_fu, last + 1),
                $sformatf("%s: request in %0d granted", what, last + 1));
    expect_record(env, head, RET_COMPLETE, 0, head.vl, what);
    expect_survived(env, next, what);
    foreach (fillers[i]) expect_survived(env, fillers[i], what);
  endtask

  // A decided load retires in its event cycle, while its FU still asks for the group at the stop or, on
  // another round, for a completed group below it
  task stop_case(avc_env env, bit completed_group);
    avc_instr load = manual_mem(FU_LOAD, MEM_UNIT, EEW_8, 256);
    logic [TVAL_W-1:0] tval = 64'h9600;
    int settle;
    int event_cycle;
    string what = completed_group ? "request for completed group 1 of a trapped load in its retire cycle" :
        "request for the group at the stop of a trapped load in its retire cycle";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    load.req_order = '{0, 1, 2, 3, 4, 5, 6, 7};
    if (completed_group) load.hold_from = 3;
    void'(send(env, load));
    wait_resolved(env, load);
    env.lsu.inject(load, avc_instr::xlate_range(0, 95));
    wait_grants(env, load, 8'b111, what);
    for (int i = 0; i < 40 && probe.find(load).cpl[2] == NEVER; i++) env.wait_cycles(1);
    env.wait_cycles(2);

    // Fault at the group boundary: every owed group has completed before the decision
    env.lsu.inject(load, avc_instr::xlate_fault(96, CAUSE_LOAD_PAGE, tval));
    settle = env.cycle;
    if (completed_group) begin
      inject_fu = int'(FU_LOAD);
      inject_req = '0;
      inject_req.tag = load.tag;
      inject_req.group = GROUP_W'(1);
      inject_at = settle + 1;
      inject_until_stopped = 1'b1;
      $assertoff(0, tb.dut.u_write_grant);
    end
    for (int i = 0; i < 10 && load.event_cycle < 0; i++) env.wait_cycles(1);
    inject_fu = -1;
    event_cycle = load.event_cycle;
    env.wait_cycles(4);
    if (completed_group) $asserton(0, tb.dut.u_write_grant);
    env.wait_idle();

    expect_event(env, load, ANS_TRAP, 96, 256, CAUSE_LOAD_PAGE, tval, what);
    expect_record(env, load, RET_TRAPPED, 96, 256, what);
    expect_true(env, event_cycle >= 0 && load.ret_cycle == event_cycle + 1,
                $sformatf("%s: scenario missed, event in %0d, record in %0d", what, event_cycle, load.ret_cycle));
    if (completed_group) begin
      expect_true(env, injected_cycles.size() > 0 && injected_cycles[$] == event_cycle,
                  $sformatf("%s: scenario missed, last request in %0d, event in %0d", what,
                            injected_cycles.size() > 0 ? injected_cycles[$] : -1, event_cycle));
      expect_true(env, !granted_at(inject_fu, event_cycle),
                  $sformatf("%s: request in the retire cycle %0d granted", what, event_cycle));
    end else begin
      expect_true(env, requested(load, event_cycle, 3) && !requested(load, event_cycle + 1, 3),
                  $sformatf("%s: scenario missed, group 3 requested in the event cycle %0b and after it %0b", what,
                            requested(load, event_cycle, 3), requested(load, event_cycle + 1, 3)));
      expect_true(env, err_seen == '0, $sformatf("%s: o_err_status %b", what, err_seen));
    end
  endtask

  virtual task run(avc_env env);
    stop_case(env, 1'b0);
    full_table_case(env, 0);
    full_table_case(env, 1);
    stop_case(env, 1'b1);
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    expect_true(env, err_seen[ERR_WRITE_DONE] && (err_seen & ~(ERR_W'(1) << ERR_WRITE_DONE)) == '0,
                $sformatf("o_err_status reached %b, expected only ERR_WRITE_DONE", err_seen));
    print_figures(env);
  endfunction
endclass
