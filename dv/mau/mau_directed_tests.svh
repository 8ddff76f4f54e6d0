// Directed tests

// Base of the directed tests: no random stream, no random faults, checks of each stop
class mau_directed_test extends mau_test;
  mau_op expect_ops[$];
  int expect_elems[$];
  answer_kind_e expect_kinds[$];

  virtual function void configure(mau_env env);
    env.knobs.random_traffic = 1'b0;
    env.knobs.fault_pct = 0;
    env.knobs.misalign_pct = 0;
    env.knobs.phantom_pct = 0;
    env.apply_knobs();
    setup(env);
  endfunction

  virtual function void setup(mau_env env);
  endfunction

  // Virtual address of page n of the test's region
  function logic [VA_W-1:0] page(int n);
    return 64'h8000_0000 + VA_W'(n) * 4096;
  endfunction

  function logic [VPN_W-1:0] vpn(int n);
    return page(n) >> PAGE_W;
  endfunction

  function mau_op make(bit store, mem_mode_e mode, eew_e eew, int evl, logic [VA_W-1:0] base, int nf = 1,
                       logic [VA_W-1:0] stride = '0);
    mau_op op = new();
    op.store = store;
    op.mode = mode;
    op.eew = eew;
    op.idx_eew = eew;
    op.evl = evl;
    op.base = base;
    op.nf = nf;
    op.stride = stride;
    return op;
  endfunction

  function mau_op send(mau_env env, mau_op op);
    $display("cycle %0d: send %s", env.cycle, op.name());
    return env.send(op);
  endfunction

  // The instruction must stop with this kind at this element, or complete when kind is ANS_NONE
  function void expect_stop(mau_op op, answer_kind_e kind, int elem = 0);
    expect_ops.push_back(op);
    expect_kinds.push_back(kind);
    expect_elems.push_back(elem);
  endfunction

  task wait_done(mau_env env, mau_op op);
    env.wait_retired(op);
    while (op.accesses_left(env.cycle) > 0 && !op.abandoned) env.wait_cycles(1);
  endtask

  virtual function void final_check(mau_env env);
    foreach (expect_ops[i]) begin
      mau_op op = expect_ops[i];
      if (expect_kinds[i] == ANS_NONE)
        env.sb.check(op.retired && !op.stopped, $sformatf("%s did not complete", op.name()));
      else
        env.sb.check(op.stopped && op.stop_kind == expect_kinds[i] && op.stop == expect_elems[i],
                     $sformatf("%s stopped %0d with %s at %0d, expected %s at %0d", op.name(), op.stopped,
                               op.stop_kind.name(), op.stop, expect_kinds[i].name(), expect_elems[i]));
    end
    extra_check(env);
  endfunction

  virtual function void extra_check(mau_env env);
  endfunction
endclass

// M1: a flush while the intake is full, with the tag reused before the intake frees
class mau_m1_flush_full_intake_test extends mau_directed_test;
  `mau_register_test(mau_m1_flush_full_intake_test, "mau_m1_flush_full_intake")

  virtual function void setup(mau_env env);
    env.knobs.instr_gap_pct = 0;
  endfunction

  virtual task run(mau_env env);
    mau_op ops[$];
    mau_op waiting;
    mau_op reuse;
    for (int round = 0; round < 2; round++) begin
      ops.delete();

      // Fill the records with loads whose lookups are all held
      env.tlb.hold = 1'b1;
      for (int i = 0; i < 12; i++)
        ops.push_back(send(env, make(round == 1 && i % 3 == 0, MEM_UNIT, EEW_32, 8, page(round * 40 + i))));
      for (int i = 0; i < 40 && !env.vcu.instr_presenting; i++) env.wait_cycles(1);
      env.wait_cycles(30);
      waiting = null;
      foreach (ops[i])
        if (!ops[i].accepted && ops[i].dispatched) begin
          waiting = ops[i];
          break;
        end
      if (waiting == null) begin
        env.sb.fail("the intake took every instruction, so none waits on the port");
        env.tlb.hold = 1'b0;
        return;
      end
      $display("cycle %0d: intake full, %s waits on the port; flush from it", env.cycle, waiting.name());
      env.vcu.flush_from = waiting;
      env.vcu.flush_request = 1'b1;
      env.wait_cycles(KILL_DRAIN + 2);

      // The tag comes back to a different load with a fault at element 2
      env.map.set(vpn(round * 40 + 30), 1'b1);
      reuse = send(env, make(1'b0, MEM_UNIT, EEW_32, 8, page(round * 40 + 30) - 8));
      for (int i = 0; i < 20 && !reuse.dispatched; i++) env.wait_cycles(1);
      env.sb.check(reuse.tag == waiting.tag,
                   $sformatf("reused tag %0d, expected the killed tag %0d", reuse.tag, waiting.tag));
      expect_stop(reuse, ANS_TRAP, 2);
      env.wait_cycles(10);
      env.tlb.hold = 1'b0;
      wait_done(env, reuse);
    end
  endtask

  virtual function void extra_check(mau_env env);
    env.sb.check(env.vcu.killed_instr_presented > 0, "no killed instruction was presented in its broadcast cycle");
  endfunction
endclass

// M2: a kill while a lookup is owed, the tag reused by a store with releases and a trap,
// and a retire record and a kill for one tag in one cycle
class mau_m2_kill_owed_lookup_test extends mau_directed_test;
  `mau_register_test(mau_m2_kill_owed_lookup_test, "mau_m2_kill_owed_lookup")

  virtual task run(mau_env env);
    mau_op load;
    mau_op store;
    mau_op fill[$];

    // The load's lookup is held
    env.map.set(vpn(1), 1'b0, 1'b0, 100000);
    load = send(env, make(1'b0, MEM_STRIDED, EEW_64, 16, page(1), 1, 64'd8));
    env.wait_intake(load);
    for (int i = 0; i < 200 && !env.tlb.owes(vpn(1)); i++) env.wait_cycles(1);
    env.sb.check(env.tlb.owes(vpn(1)), "the load's lookup never went out");
    $display("cycle %0d: lookup owed for %s; flush it", env.cycle, load.name());
    env.vcu.flush_from = load;
    env.vcu.flush_request = 1'b1;
    env.wait_cycles(KILL_DRAIN + 1);

    // A store takes the tag, is released in steps and traps at element 20 on its second page
    env.map.set(vpn(3), 1'b1);
    store = make(1'b1, MEM_UNIT, EEW_32, 24, page(3) - 80);
    store.hold_release = 1'b1;
    void'(send(env, store));
    env.wait_intake(store);
    env.sb.check(store.tag == load.tag, $sformatf("store got tag %0d, expected %0d", store.tag, load.tag));
    expect_stop(store, ANS_TRAP, 20);
    env.wait_cycles(20);
    store.hold_release = 1'b0;
    env.wait_cycles(20);
    $display("cycle %0d: answer the dead load's lookup", env.cycle);
    env.tlb.release_page(vpn(1), 3);
    wait_done(env, store);

    // Fill the VCU table so that a dispatch takes the slot of the retiring head, then kill it
    env.vcu.kill_on_reuse = 1'b1;
    env.knobs.dispatch_gap_pct = 0;
    for (int i = 0; i < 2 * NUM_ENTRIES; i++) begin
      if (i % 4 == 0) fill.push_back(send(env, make(i % 8 == 0, MEM_UNIT, EEW_8, 32, page(10 + i))));
      else void'(env.arith());
    end
    foreach (fill[i]) wait_done(env, fill[i]);
    env.wait_cycles(50);
  endtask

  virtual function void extra_check(mau_env env);
    env.sb.check(env.vcu.retire_kill_same_cycle > 0, "no cycle carried a retire record and a kill for one tag");
  endfunction
endclass

// M3: segments across two pages with faults on either or both, answered in either order
class mau_m3_segment_pages_test extends mau_directed_test;
  `mau_register_test(mau_m3_segment_pages_test, "mau_m3_segment_pages")

  virtual task run(mau_env env);
    int n = 0;
    mem_mode_e modes[3] = '{MEM_UNIT, MEM_STRIDED, MEM_INDEXED};
    foreach (modes[m])
      for (int store = 0; store < 2; store++)
        for (int faults = 0; faults < 4; faults++)
          for (int order = 0; order < 2; order++) begin
            mau_op op;
            bit low = faults[0];
            bit high = faults[1];
            int expected;

            // Segment 0 starts 8 bytes below the page boundary, four fields of e32
            env.map.set(vpn(n), low, 1'b0, order ? 1 : 25);
            env.map.set(vpn(n + 1), high, 1'b1, order ? 25 : 1);
            op = make(store, modes[m], EEW_32, 4, page(n + 1) - 8, 4, 64'd4096);
            if (modes[m] == MEM_INDEXED) begin
              op.base = page(n);
              op.idx_eew = EEW_16;
              op.index[0] = 4096 - 8;
              op.index[1] = 4096 - 16;
              op.index[2] = 4096 + 32;
              op.index[3] = 4096 - 4;
            end
            if (modes[m] == MEM_STRIDED) begin
              env.map.set(vpn(n + 2), 1'b0);
              env.map.set(vpn(n + 3), 1'b0);
              env.map.set(vpn(n + 4), 1'b0);
            end
            n += 6;
            void'(send(env, op));
            expected = low || high ? 0 : -1;
            if (expected < 0) expect_stop(op, ANS_NONE);
            else expect_stop(op, ANS_TRAP, 0);
            wait_done(env, op);
            if (low || high)
              env.sb.check(op.seen_cause == op.elem_cause[0] && op.seen_tval == op.elem_tval[0],
                           $sformatf("%s trapped with cause %0d tval %h", op.name(), op.seen_cause, op.seen_tval));
          end
  endtask
endclass

// M4: access faults on whole pages inside every kind of access
class mau_m4_pmp_pages_test extends mau_directed_test;
  `mau_register_test(mau_m4_pmp_pages_test, "mau_m4_pmp_pages")

  virtual task run(mau_env env);
    mau_op op;
    int n = 0;
    for (int store = 0; store < 2; store++) begin
      // Unit-stride across a denied page: elements 16 to 31 sit on it
      env.map.set(vpn(n + 1), 1'b1, 1'b1);
      op = send(env, make(store, MEM_UNIT, EEW_32, 32, page(n + 1) - 64));
      expect_stop(op, ANS_TRAP, 16);
      wait_done(env, op);
      n += 4;

      // Strided every 256 bytes: element 16 is the first on the denied page
      env.map.set(vpn(n + 1), 1'b1, 1'b1);
      op = send(env, make(store, MEM_STRIDED, EEW_64, 24, page(n), 1, 64'd256));
      expect_stop(op, ANS_TRAP, 16);
      wait_done(env, op);
      n += 4;

      // Indexed: elements 5 and 9 land on the denied page
      env.map.set(vpn(n + 2), 1'b1, 1'b1);
      op = make(store, MEM_INDEXED, EEW_16, 12, page(n));
      op.idx_eew = EEW_16;
      for (int i = 0; i < 12; i++) op.index[i] = VA_W'(i * 64);
      op.index[5] = 2 * 4096 + 64;
      op.index[9] = 2 * 4096 + 8;
      void'(send(env, op));
      expect_stop(op, ANS_TRAP, 5);
      wait_done(env, op);
      n += 4;
    end

    // Fault-only-first: trim at the denied page, trap when element 0 is on it
    env.map.set(vpn(n + 1), 1'b1, 1'b1);
    op = send(env, make(1'b0, MEM_FOF, EEW_32, 32, page(n + 1) - 64));
    expect_stop(op, ANS_TRIM, 16);
    wait_done(env, op);
    op = send(env, make(1'b0, MEM_FOF, EEW_32, 32, page(n + 1)));
    expect_stop(op, ANS_TRAP, 0);
    wait_done(env, op);
  endtask
endclass

// M5: a kill with load accesses in flight and the tag reused at once
class mau_m5_kill_load_in_flight_test extends mau_directed_test;
  `mau_register_test(mau_m5_kill_load_in_flight_test, "mau_m5_kill_load_in_flight")

  virtual function void setup(mau_env env);
    env.knobs.mem_ready_pct = 50;
    env.apply_knobs();
  endfunction

  virtual task run(mau_env env);
    for (int round = 0; round < 6; round++) begin
      mau_op first;
      mau_op second;
      mau_op reuse;
      first = send(env, make(1'b0, MEM_UNIT, EEW_64, 32, page(round * 8)));
      second = send(env, make(1'b0, MEM_STRIDED, EEW_32, 32, page(round * 8 + 2), 1, 64'd64));
      while (first.accesses < 2 + round && !first.retired) env.wait_cycles(1);
      $display("cycle %0d: %0d accesses of %s issued; flush it", env.cycle, first.accesses, first.name());
      env.vcu.flush_from = first;
      env.vcu.flush_request = 1'b1;
      env.wait_cycles(1);
      while (env.vcu.cycle <= env.vcu.drain_end) env.wait_cycles(1);
      reuse = send(env, make(1'b0, MEM_UNIT, EEW_64, 32, page(round * 8 + 4)));
      wait_done(env, reuse);
      env.sb.check(reuse.tag == first.tag || first.retired,
                   $sformatf("reused tag %0d, expected %0d", reuse.tag, first.tag));
    end
  endtask

  virtual function void extra_check(mau_env env);
    env.sb.check(env.mem.dropped > 0, "no load data of a killed load was in flight");
    env.sb.check(env.sb.kill_report_late <= 2,
                 $sformatf("a report for a killed tag came %0d cycles after the broadcast", env.sb.kill_report_late));
  endfunction
endclass

// M6: a gather alternating between an answered page and a missing one
class mau_m6_gather_latency_test extends mau_directed_test;
  `mau_register_test(mau_m6_gather_latency_test, "mau_m6_gather_latency")

  virtual function void setup(mau_env env);
    env.fast_ports();
  endfunction

  virtual task run(mau_env env);
    int worst = -1;
    for (int round = 0; round < 6; round++) begin
      int n = round * 4;
      int answer;
      int cycles[$];
      mau_op op = make(round % 2, MEM_INDEXED, EEW_64, 16, page(n), round < 4 ? 1 : 2);
      op.idx_eew = EEW_16;

      // Even elements on an answered page, odd ones on a page answered 30 cycles late
      env.map.set_delay(vpn(n + 1), 30);
      for (int i = 0; i < 16; i++) op.index[i] = VA_W'(i % 2 ? 4096 + i * 16 : i * 16);
      void'(send(env, op));
      expect_stop(op, ANS_NONE);
      wait_done(env, op);

      // First two by t + 2, then two a cycle
      answer = env.tlb.response_cycles[vpn(n + 1)];
      for (int i = 1; i < 16; i += 2) cycles.push_back(op.report_cycle[i]);
      cycles.sort();
      foreach (cycles[k]) worst = max2(worst, cycles[k] - (answer + 2 + k / 2));
      $display("cycle %0d: %s answered in cycle %0d, reports in cycles %p", env.cycle, op.name(), answer, cycles);
    end
    $display("figure: TLB answer to its reports: at most %0d cycles behind two by t + 2, then two a cycle (target 0)",
             worst);
    env.sb.check(worst <= 0, $sformatf("reports after an answer came up to %0d cycles late", worst));
  endtask
endclass

// M7: a kill of an indexed instruction in mid-beats, and an early fault with beats still to come
class mau_m7_kill_mid_beats_test extends mau_directed_test;
  `mau_register_test(mau_m7_kill_mid_beats_test, "mau_m7_kill_mid_beats")

  function mau_op gather(int n, int evl, bit masked = 1'b0);
    mau_op op = make(1'b0, MEM_INDEXED, EEW_32, evl, page(n));
    op.idx_eew = EEW_64;
    op.masked = masked;
    for (int i = 0; i < evl; i++) op.index[i] = VA_W'(urange(0, 1000) * 4);
    return op;
  endfunction

  virtual task run(mau_env env);
    mau_op op;
    mau_op next;
    for (int round = 0; round < 4; round++) begin
      // Kill with beats left, one of them perhaps in the broadcast cycle
      env.knobs.opnd_gap_pct = 60;
      op = send(env, gather(round * 10, 32, round % 2));
      next = send(env, gather(round * 10 + 4, 16));
      for (int i = 0; i < 400 && !(op.accepted && op.beats_left <= 6 - round); i++) env.wait_cycles(1);
      env.knobs.opnd_gap_pct = 0;
      $display("cycle %0d: %0d beats of %s left; flush it", env.cycle, op.beats_left, op.name());
      env.vcu.flush_from = op;
      env.vcu.flush_request = 1'b1;
      env.wait_cycles(KILL_DRAIN + 1);
      next = send(env, gather(round * 10 + 6, 24));
      expect_stop(next, ANS_NONE);
      wait_done(env, next);
    end

    // A misaligned index at element 1 stops the walk with six beats still to come
    for (int round = 0; round < 2; round++) begin
      op = gather(60 + round * 10, 28);
      op.index[1] = 64'd6;
      if (round == 1) begin
        op.index[1] = 64'd8;
        env.map.set(vpn(60 + round * 10), 1'b1);
      end
      void'(send(env, op));
      expect_stop(op, ANS_TRAP, round == 0 ? 1 : 0);
      wait_done(env, op);
      next = send(env, gather(64 + round * 10, 20));
      expect_stop(next, ANS_NONE);
      wait_done(env, next);
    end
  endtask

  virtual function void extra_check(mau_env env);
    env.sb.check(env.sb.kill_report_late <= 2,
                 $sformatf("a report for a killed tag came %0d cycles after the broadcast", env.sb.kill_report_late));
    env.sb.check(env.vcu.killed_beat_presented > 0, "no beat of a killed tag was presented in its broadcast cycle");
  endfunction
endclass

// A trapped indexed load retires with beats still owed, and its tag comes back to a new one
class mau_beats_after_retire_test extends mau_directed_test;
  `mau_register_test(mau_beats_after_retire_test, "mau_beats_after_retire")

  virtual task run(mau_env env);
    for (int round = 0; round < 3; round++) begin
      mau_op trapped = make(1'b0, MEM_INDEXED, EEW_32, 32, page(round * 8));
      mau_op reuse;
      trapped.idx_eew = EEW_64;
      trapped.masked = round == 1;
      for (int i = 0; i < 32; i++) trapped.index[i] = VA_W'(i * 8);
      trapped.index[0] = 64'd2;
      expect_stop(trapped, ANS_TRAP, 0);

      // Slow beats, so that most of them are still owed when the load retires
      env.knobs.opnd_gap_pct = 90;
      void'(send(env, trapped));
      env.wait_retired(trapped);
      $display("cycle %0d: %s retired with %0d beats owed", env.cycle, trapped.name(), trapped.beats_left);
      env.sb.check(trapped.beats_left > 0, "the trapped load owed no beats at its retirement");

      // Walk the tags round to the trapped one
      for (int i = 0; i < NUM_ENTRIES - 1; i++) void'(env.arith());
      reuse = make(round == 2, MEM_INDEXED, EEW_16, 24, page(round * 8 + 4));
      reuse.idx_eew = EEW_32;
      for (int i = 0; i < 24; i++) reuse.index[i] = VA_W'(i * 6);
      void'(send(env, reuse));
      expect_stop(reuse, ANS_NONE);
      while (!reuse.dispatched) env.wait_cycles(1);
      env.sb.check(reuse.tag == trapped.tag, $sformatf("reused tag %0d, expected %0d", reuse.tag, trapped.tag));
      $display("cycle %0d: %s takes the tag with %0d beats of the trapped load still owed", env.cycle, reuse.name(),
               trapped.beats_left);
      env.knobs.opnd_gap_pct = 0;
      wait_done(env, reuse);
    end
  endtask
endclass

// An indexed access whose lower fault arrives after a higher one
class mau_indexed_late_fault_test extends mau_directed_test;
  `mau_register_test(mau_indexed_late_fault_test, "mau_indexed_late_fault")

  virtual task run(mau_env env);
    for (int store = 0; store < 2; store++)
      for (int round = 0; round < 3; round++) begin
        int n = store * 40 + round * 10;
        mau_op op = make(store, MEM_INDEXED, EEW_32, 16, page(n), round == 2 ? 2 : 1);
        op.idx_eew = EEW_16;
        for (int i = 0; i < 16; i++) op.index[i] = VA_W'(i * 16);

        // Element 3 faults late on a slow page, element 9 early on a fast one
        env.map.set(vpn(n + 1), 1'b1, round == 1, 40);
        env.map.set(vpn(n + 2), 1'b1, round != 1, 0);
        op.index[3] = 4096 + 32;
        op.index[9] = 2 * 4096 + 64;
        void'(send(env, op));
        expect_stop(op, ANS_TRAP, 3);
        wait_done(env, op);
        env.sb.check(op.reported[9] && op.report_cycle[9] < op.report_cycle[3] || !op.reported[9],
                     $sformatf("%s: the fault at 9 did not come first", op.name()));
      end
  endtask
endclass

// Fault-only-first with the fault at element 0 and at a later element
class mau_fof_faults_test extends mau_directed_test;
  `mau_register_test(mau_fof_faults_test, "mau_fof_faults")

  virtual task run(mau_env env);
    mau_op op;
    int n = 0;
    for (int nf = 1; nf <= 3; nf += 2)
      for (int e = 0; e < 4; e++) begin
        int size = eew_bytes(eew_e'(e)) * nf;
        int evl = nf == 3 ? 64 / eew_bytes(eew_e'(e)) : 256 / eew_bytes(eew_e'(e));

        // Fault on the first page: trap at element 0
        env.map.set(vpn(n), 1'b1, e % 2);
        op = make(1'b0, MEM_FOF, eew_e'(e), evl, page(n) + 4096 - size * 2, nf);
        op.base = page(n);
        void'(send(env, op));
        expect_stop(op, ANS_TRAP, 0);
        wait_done(env, op);

        // Fault on the next page: trim at its first element
        env.map.set(vpn(n + 2), 1'b0);
        env.map.set(vpn(n + 3), 1'b1, e % 2);
        op = make(1'b0, MEM_FOF, eew_e'(e), evl, page(n + 3) - size * 5, nf);
        void'(send(env, op));
        expect_stop(op, ANS_TRIM, 5);
        wait_done(env, op);

        // Masked off below the fault, with vstart past element 0
        op = make(1'b0, MEM_FOF, eew_e'(e), evl, page(n + 3) - size * 5, nf);
        op.masked = 1'b1;
        op.vstart = 2;
        op.mask[3] = 1'b0;
        void'(send(env, op));
        expect_stop(op, ANS_TRIM, 5);
        wait_done(env, op);
        n += 5;
      end
  endtask
endclass

// Every memory mode and EEW, with and without segments and masks
class mau_modes_test extends mau_directed_test;
  `mau_register_test(mau_modes_test, "mau_modes")

  virtual task run(mau_env env);
    mau_op ops[$];
    int n = 0;
    mem_mode_e modes[6] = '{MEM_UNIT, MEM_STRIDED, MEM_INDEXED, MEM_FOF, MEM_WHOLE, MEM_MASK};
    foreach (modes[m])
      for (int e = 0; e < 4; e++)
        for (int nf = 1; nf <= 4; nf += 3)
          for (int masked = 0; masked < 2; masked++)
            for (int store = 0; store < 2; store++) begin
              mau_op op;
              int size = eew_bytes(eew_e'(e));
              if (store && modes[m] == MEM_FOF) continue;
              if ((nf > 1 || masked) && modes[m] inside {MEM_WHOLE, MEM_MASK}) continue;
              if (modes[m] == MEM_MASK && e > 0) continue;
              op = make(store, modes[m], eew_e'(e), 1, page(n * 3) + VA_W'(urange(0, 200) * size), nf,
                        VA_W'(size * nf * urange(1, 5)));
              case (modes[m])
                MEM_WHOLE: op.evl = 2 * 32 / size;
                MEM_MASK: op.evl = urange(1, 32);
                default: op.evl = urange(1, min2(256, (8 / nf) * 32 / size));
              endcase
              if (modes[m] == MEM_INDEXED) begin
                op.idx_eew = eew_e'(urange(1, 3));
                op.evl = min2(op.evl, 256 / eew_bytes(op.idx_eew));
                for (int i = 0; i < op.evl; i++) op.index[i] = VA_W'(urange(0, 2000) * size);
              end
              op.masked = masked;
              if (masked) for (int i = 0; i < VLEN; i++) op.mask[i] = chance(60);
              void'(send(env, op));
              expect_stop(op, ANS_NONE);
              ops.push_back(op);
              n++;
            end
    foreach (ops[i]) wait_done(env, ops[i]);
  endtask
endclass

// Negative and zero strides, with segments, masks and a fault
class mau_stride_test extends mau_directed_test;
  `mau_register_test(mau_stride_test, "mau_stride")

  virtual task run(mau_env env);
    mau_op op;
    int n = 0;
    for (int store = 0; store < 2; store++)
      for (int e = 0; e < 4; e++)
        for (int nf = 1; nf <= 3; nf += 2) begin
          int size = eew_bytes(eew_e'(e));
          int evl = min2(24, (8 / nf) * 32 / size);

          // Zero stride: every element at one address
          op = send(env, make(store, MEM_STRIDED, eew_e'(e), evl, page(n) + 40 * size, nf, '0));
          expect_stop(op, ANS_NONE);

          // Negative stride across a page boundary downwards
          op = send(env, make(store, MEM_STRIDED, eew_e'(e), evl, page(n + 2) + 64 * size, nf,
                              -VA_W'(size * nf * 9)));
          op.masked = chance(50);
          for (int i = 0; i < VLEN; i++) op.mask[i] = chance(70);
          expect_stop(op, ANS_NONE);

          // Negative stride into a faulting page at element 3
          env.map.set(vpn(n + 5), 1'b1, store);
          op = send(env, make(store, MEM_STRIDED, eew_e'(e), evl, page(n + 7) + 16 * size, nf,
                              -VA_W'(4096 / 2)));
          expect_stop(op, ANS_TRAP, 3);
          wait_done(env, op);
          n += 8;
        end
  endtask
endclass

// vstart above 0 and at or above evl
class mau_vstart_test extends mau_directed_test;
  `mau_register_test(mau_vstart_test, "mau_vstart")

  virtual task run(mau_env env);
    mau_op ops[$];
    int n = 0;
    mem_mode_e modes[6] = '{MEM_UNIT, MEM_STRIDED, MEM_INDEXED, MEM_FOF, MEM_WHOLE, MEM_MASK};
    foreach (modes[m])
      for (int round = 0; round < 8; round++) begin
        mau_op op;
        eew_e eew = modes[m] == MEM_MASK ? EEW_8 : eew_e'(urange(0, 3));
        int size = eew_bytes(eew);
        int nf = modes[m] inside {MEM_WHOLE, MEM_MASK} || round % 2 ? 1 : 2;
        op = make(modes[m] != MEM_FOF && round % 3 == 0, modes[m], eew, 1, page(n * 2) + VA_W'(urange(0, 300) * size),
                  nf, VA_W'(size * nf * 3));
        case (modes[m])
          MEM_WHOLE: op.evl = 32 / size;
          MEM_MASK: op.evl = urange(1, 32);
          default: op.evl = urange(1, min2(256, (8 / nf) * 32 / size));
        endcase
        if (modes[m] == MEM_INDEXED) begin
          op.idx_eew = EEW_32;
          op.evl = min2(op.evl, 64);
          for (int i = 0; i < op.evl; i++) op.index[i] = VA_W'(urange(0, 2000) * size);
        end
        case (round % 4)
          0: op.vstart = urange(1, op.evl - 1 > 0 ? op.evl - 1 : 1);
          1: op.vstart = op.evl;
          2: op.vstart = min2(255, op.evl + urange(1, 20));
          default: op.vstart = op.evl > 1 ? op.evl - 1 : 0;
        endcase
        op.masked = round == 4 && !(modes[m] inside {MEM_WHOLE, MEM_MASK});
        for (int i = 0; i < VLEN; i++) op.mask[i] = chance(50);
        void'(send(env, op));
        ops.push_back(op);
        n++;
      end
    foreach (ops[i]) wait_done(env, ops[i]);
  endtask

  virtual function void extra_check(mau_env env);
    foreach (env.vcu.all_ops[i]) begin
      mau_op op = env.vcu.all_ops[i];
      if (op.vstart >= op.evl)
        env.sb.check(op.reports == 0 && op.accesses == 0,
                     $sformatf("%s has no elements but got %0d reports and %0d accesses", op.name(), op.reports,
                               op.accesses));
    end
  endfunction
endclass

// A store waits for its release with a younger load behind it
class mau_store_release_test extends mau_directed_test;
  `mau_register_test(mau_store_release_test, "mau_store_release")

  virtual task run(mau_env env);
    for (int round = 0; round < 4; round++) begin
      mau_op store = make(1'b1, MEM_UNIT, EEW_32, 40, page(round * 4) + 16);
      mau_op load = make(1'b0, round % 2 ? MEM_STRIDED : MEM_UNIT, EEW_64, 8, page(round * 4 + 2), 1, 64'd24);
      store.hold_release = 1'b1;
      void'(send(env, store));
      void'(send(env, load));
      expect_stop(store, ANS_NONE);
      expect_stop(load, ANS_NONE);

      // The load translates but must not pass the store
      for (int i = 0; i < 300 && load.unreported(load.evl) != ""; i++) env.wait_cycles(1);
      env.wait_cycles(20);
      env.sb.check(load.accesses == 0, $sformatf("%s issued %0d accesses ahead of the unreleased store",
                                                 load.name(), load.accesses));
      $display("cycle %0d: load translated and waiting; release the store", env.cycle);
      store.hold_release = 1'b0;
      wait_done(env, load);
      wait_done(env, store);
      env.sb.check(load.first_access_cycle > store.last_access_cycle, "the load's first access came before the store's last");
    end
  endtask
endclass

// Full record, slot and piece queues
class mau_full_queues_test extends mau_directed_test;
  `mau_register_test(mau_full_queues_test, "mau_full_queues")

  virtual task run(mau_env env);
    mau_op ops[$];

    // Records: more instructions than records while the TLB holds every answer
    env.tlb.hold = 1'b1;
    for (int i = 0; i < NUM_RECORDS + 4; i++) ops.push_back(send(env, make(i % 3 == 0, MEM_UNIT, EEW_16, 12, page(i))));
    env.wait_cycles(60);
    $display("cycle %0d: records full, %0d instructions still on the port", env.cycle, env.vcu.instr_q.size());
    env.sb.check(env.vcu.instr_q.size() > 0, "the intake took every instruction with the TLB held");
    env.tlb.hold = 1'b0;
    foreach (ops[i]) wait_done(env, ops[i]);

    // Lookup slots: one instruction on twelve pages
    ops.delete();
    env.tlb.hold = 1'b1;
    ops.push_back(send(env, make(1'b0, MEM_STRIDED, EEW_64, 12, page(40), 1, 64'd4096)));
    ops.push_back(send(env, make(1'b1, MEM_STRIDED, EEW_64, 12, page(60) + 8, 1, 64'd4096)));
    env.wait_cycles(60);
    env.sb.check(env.tlb.owed.size() <= NUM_LOOKUPS, "more lookups owed than slots");
    $display("cycle %0d: %0d lookups owed", env.cycle, env.tlb.owed.size());
    env.tlb.hold = 1'b0;
    foreach (ops[i]) wait_done(env, ops[i]);

    // Piece queue: the memory port stalls under a long stream
    ops.delete();
    env.mem.ready_pct = 0;
    for (int i = 0; i < 3; i++) ops.push_back(send(env, make(i == 1, MEM_UNIT, EEW_8, 256, page(80 + i))));
    env.wait_cycles(80);
    $display("cycle %0d: memory port held, %0d accesses owed", env.cycle, env.owed_accesses());
    env.mem.ready_pct = 100;
    foreach (ops[i]) wait_done(env, ops[i]);
  endtask
endclass

// An instruction in the first cycle after a reset in mid-traffic
class mau_reset_first_cycle_test extends mau_directed_test;
  `mau_register_test(mau_reset_first_cycle_test, "mau_reset_first_cycle")

  int first_cycle = -1;
  mau_op first;
  int checked;

  virtual function void setup(mau_env env);
    env.knobs.instr_gap_pct = 0;
    env.knobs.dispatch_gap_pct = 0;
  endfunction

  virtual task run(mau_env env);
    for (int round = 0; round < 4; round++) begin
      mau_op ops[$];
      for (int i = 0; i < 6; i++) ops.push_back(send(env, make(i % 2, MEM_UNIT, EEW_32, 40, page(round * 20 + i) + 12)));
      env.wait_cycles(8 + round * 5);
      $display("cycle %0d: reset with %0d instructions in flight", env.cycle, env.vcu.entries.size());
      env.assert_reset(round + 1);
      while (env.reset_left > 0) env.wait_cycles(1);

      // Dispatched in the last reset cycle and presented in the first cycle after it
      first = make(round % 2, MEM_STRIDED, EEW_16, 20, page(round * 20 + 10), 1, 64'd6);
      expect_stop(first, ANS_NONE);
      first_cycle = env.cycle;
      env.vcu.dispatch_now(first);
      wait_done(env, first);
    end
  endtask

  virtual function void drive(mau_env env, ref mau_in_t in);
    if (env.cycle == first_cycle && in.rst_n) begin
      checked++;
      env.sb.check(in.instr_valid && in.instr.tag == 0,
                   "no instruction with tag 0 presented in the first cycle after reset");
    end
  endfunction

  virtual function void extra_check(mau_env env);
    env.sb.check(checked == 4, $sformatf("%0d of 4 first cycles checked", checked));
  endfunction
endclass

// Protocol errors: each sets its sticky bit and no other instruction suffers
class mau_errors_test extends mau_directed_test;
  `mau_register_test(mau_errors_test, "mau_errors")

  int inject_from = NEVER;
  bit injected;
  int injected_cycle;
  bit stray;
  int kind;

  virtual task run(mau_env env);
    mau_op ops[$];
    int gap = env.knobs.opnd_gap_pct;
    $assertoff(0, tb_mau.dut);
    env.expected_errors = '1;
    for (kind = 0; kind < MAU_ERR_W; kind++) begin
      // A stray beat is taken only while a record owes beats, so slow the indexed load's beats down
      env.knobs.opnd_gap_pct = kind == MERR_OPERAND ? 90 : gap;
      for (int i = 0; i < 4; i++) begin
        ops.push_back(send(env, make(i % 2, i == 2 ? MEM_INDEXED : MEM_UNIT, EEW_32, 20, page(kind * 8 + i))));
        if (i == 2) for (int k = 0; k < 20; k++) ops[$].index[k] = VA_W'(k * 12);
        if (i == 2 && kind == MERR_OPERAND) begin
          ops[$].idx_eew = EEW_64;
          ops[$].masked = 1'b1;
        end
      end
      env.wait_cycles(6);
      injected = 1'b0;
      inject_from = env.cycle;
      while (!injected) env.wait_cycles(1);
      inject_from = NEVER;
      while (env.cycle <= injected_cycle + 3 && !env.seen_errors[kind]) env.wait_cycles(1);
      env.sb.check(env.seen_errors[kind], $sformatf("error bit %0d not set by 3 cycles after the input in cycle %0d",
                                                    kind, injected_cycle));
      $display("cycle %0d: protocol error %0d sent, status %b", env.cycle, kind, env.seen_errors);
      foreach (ops[i]) wait_done(env, ops[i]);
    end
    env.wait_cycles(20);
    $asserton(0, tb_mau.dut);
  endtask

  virtual function void drive(mau_env env, ref mau_in_t in);
    if (env.cycle < inject_from || injected) return;
    case (kind)
      MERR_TLB_ID: begin
        // Response for an ID with no outstanding request
        if (in.tlb_rsp_valid) return;
        for (int id = 0; id < NUM_LOOKUPS; id++)
          if (!env.tlb.outstanding[id]) begin
            in.tlb_rsp_valid = 1'b1;
            in.tlb_rsp.id = lookup_id_t'(id);
            injected = 1'b1;
            injected_cycle = env.cycle;
            return;
          end
      end
      MERR_OPERAND: begin
        // Beat for a tag that owns no instruction and was not killed
        if (in.opnd_valid || !env.vcu.records_owe()) return;
        in.opnd_valid = 1'b1;
        in.opnd.tag = vcu_tag_t'(env.vcu.next_tag + 3);
        env.vcu.foreign_beat = 1'b1;
      end
      MERR_INSTR_FIELDS: begin
        // Segment access of eight fields over two registers each
        if (in.instr_valid) return;
        in.instr_valid = 1'b1;
        in.instr.tag = vcu_tag_t'(env.vcu.next_tag + 5);
        in.instr.mem_mode = MEM_UNIT;
        in.instr.nf_m1 = 3'd7;
        in.instr.eew = EEW_64;
        in.instr.evl = 9'd8;
        in.instr.vstart = '0;
        in.instr.masked = 1'b0;
        env.vcu.foreign_instr = 1'b1;
      end
      default: begin
        env.mem.stray_ready = 1'b1;
        stray = 1'b1;
      end
    endcase
  endfunction

  // Count an injection once it is taken
  virtual function void observe(mau_env env, mau_in_t in, mau_out_t out);
    if (!injected) injected_cycle = env.cycle;
    if (env.vcu.foreign_beat && in.opnd_valid && out.opnd_ready) injected = 1'b1;
    if (env.vcu.foreign_instr && in.instr_valid && out.instr_ready) injected = 1'b1;
    if (stray) begin
      if (in.mem_ready && !out.mem_valid) injected = 1'b1;
      env.mem.stray_ready = 1'b0;
      stray = 1'b0;
    end
  endfunction
endclass

// Upper half of the address space and the wrap at 2^64
class mau_upper_addresses_test extends mau_directed_test;
  `mau_register_test(mau_upper_addresses_test, "mau_upper_addresses")

  virtual task run(mau_env env);
    mau_op ops[$];
    logic [VA_W-1:0] upper = 64'h8000_0000_0000_0000;
    mem_mode_e modes[3] = '{MEM_UNIT, MEM_STRIDED, MEM_INDEXED};
    int n = 0;

    // Each shape with address bit 63 set
    foreach (modes[m])
      for (int e = 0; e < 4; e++)
        for (int store = 0; store < 2; store++) begin
          int size = eew_bytes(eew_e'(e));
          int nf = (e + store) % 2 ? 3 : 1;
          mau_op op = make(store, modes[m], eew_e'(e), min2(20, (8 / nf) * 32 / size),
                           upper + page(n * 2) + VA_W'(urange(0, 100) * size), nf, VA_W'(size * nf * 37));
          op.idx_eew = EEW_32;
          if (modes[m] == MEM_INDEXED)
            for (int i = 0; i < op.evl; i++) op.index[i] = VA_W'(urange(0, 1500) * size);
          ops.push_back(send(env, op));
          expect_stop(ops[$], ANS_NONE);
          n++;
        end

    // Unit-stride and strided accesses that wrap from the last page to page 0
    for (int store = 0; store < 2; store++) begin
      ops.push_back(send(env, make(store, MEM_UNIT, EEW_32, 40, -VA_W'(64))));
      expect_stop(ops[$], ANS_NONE);
      ops.push_back(send(env, make(store, MEM_STRIDED, EEW_64, 12, VA_W'(8 * 40), 1, -VA_W'(8 * 9))));
      expect_stop(ops[$], ANS_NONE);
    end
    foreach (ops[i]) wait_done(env, ops[i]);
    $display("cycle %0d: %0d instructions in the upper half and across the wrap done", env.cycle, ops.size());
  endtask
endclass
