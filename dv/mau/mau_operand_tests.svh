// Operand beats ahead of their instruction

// Base of the tests whose beats may come before the MAU takes their instruction
class mau_early_beat_test extends mau_directed_test;
  virtual function void setup(mau_env env);
    env.knobs.early_beat_pct = 100;
    more_setup(env);
  endfunction

  virtual function void more_setup(mau_env env);
  endfunction

  // Unit-stride stores that wait for their release, one for each record
  task fill_records(mau_env env, ref mau_op stores[$], input int first_page, input bit beats = 1'b0);
    for (int i = 0; i < NUM_RECORDS; i++) begin
      mau_op store = make(1'b1, MEM_UNIT, EEW_32, 12, page(first_page + i) + 64);

      // The last store may owe beats of its own
      if (beats && i == NUM_RECORDS - 1) begin
        store = make(1'b1, MEM_INDEXED, EEW_32, 12, page(first_page + i));
        store.idx_eew = EEW_16;
        store.masked = 1'b1;
        for (int k = 0; k < VLEN; k++) store.mask[k] = k % 3 != 1;
        for (int k = 0; k < 12; k++) store.index[k] = VA_W'(k * 40);
      end
      store.hold_release = 1'b1;
      stores.push_back(send(env, store));
      expect_stop(store, ANS_NONE);
    end
    foreach (stores[i]) env.wait_intake(stores[i]);
    $display("cycle %0d: every record holds a store waiting for its release", env.cycle);
  endtask

  // Release the stores in age order, each once the one before it has finished
  task release_each(mau_env env, mau_op stores[$], int gap);
    foreach (stores[i]) begin
      stores[i].hold_release = 1'b0;
      wait_done(env, stores[i]);
      env.wait_cycles(gap);
    end
  endtask

  function mau_op masked_load(int first_page, eew_e eew, int evl, int vstart = 0);
    mau_op op = make(1'b0, MEM_UNIT, eew, evl, page(first_page) + 96);
    op.masked = 1'b1;
    op.vstart = vstart;
    for (int i = 0; i < VLEN; i++) op.mask[i] = chance(60);
    return op;
  endfunction

  function mau_op indexed_load(int first_page, eew_e index_eew, int evl, bit masked = 1'b0);
    mau_op op = make(1'b0, MEM_INDEXED, EEW_32, evl, page(first_page));
    int top;
    op.idx_eew = index_eew;
    op.masked = masked;
    for (int i = 0; i < VLEN; i++) op.mask[i] = chance(70);
    top = index_eew == EEW_8 ? 63 : 2000;
    for (int i = 0; i < evl; i++) op.index[i] = VA_W'(urange(0, top) * 4);
    return op;
  endfunction

  // Wait until the beats of an instruction have been presented and held for some cycles
  task wait_held(mau_env env, mau_op op, int cycles);
    for (int i = 0; i < 400 && op.beat_held < cycles && !op.accepted; i++) env.wait_cycles(1);
    env.sb.check(op.beat_held >= cycles && !op.accepted,
                 $sformatf("%s: beat held %0d cycles before its instruction was taken, expected %0d", op.name(),
                           op.beat_held, cycles));
  endtask

  // The first beat came before the instruction was taken, none was taken before it, and none is left
  function void check_early(mau_env env, mau_op op, bit early = 1'b1);
    env.sb.check(op.first_beat_cycle >= 0 && (op.first_beat_cycle < op.intake_cycle || !early),
                 $sformatf("%s: first beat presented in cycle %0d, instruction taken in cycle %0d", op.name(),
                           op.first_beat_cycle, op.intake_cycle));
    env.sb.check(op.first_beat_taken > op.intake_cycle,
                 $sformatf("%s: first beat taken in cycle %0d, not after its instruction in cycle %0d", op.name(),
                           op.first_beat_taken, op.intake_cycle));
    env.sb.check(op.beats_left == 0, $sformatf("%s: %0d beats never taken", op.name(), op.beats_left));
    $display("cycle %0d: %s beat first presented in cycle %0d, held %0d cycles, instruction taken in cycle %0d",
             env.cycle, op.name(), op.first_beat_cycle, op.beat_held, op.intake_cycle);
  endfunction
endclass

// Records full of stores waiting for release, with masked and indexed loads behind them whose
// beats come first
class mau_i3_early_beats_test extends mau_early_beat_test;
  `mau_register_test(mau_i3_early_beats_test, "mau_i3_early_beats")

  virtual task run(mau_env env);
    eew_e index_eews[3] = '{EEW_8, EEW_16, EEW_64};
    for (int round = 0; round < 3; round++) begin
      mau_op stores[$];
      mau_op loads[$];
      int first = round * 40;
      fill_records(env, stores, first, round == 2);

      // A masked load, then an indexed load, then in the last round a masked strided load
      loads.push_back(masked_load(first + 20, EEW_16, 40, round == 1 ? 5 : 0));
      loads.push_back(indexed_load(first + 24, index_eews[round], round == 2 ? 32 : 24, round == 1));
      if (round == 2) begin
        mau_op op = make(1'b0, MEM_STRIDED, EEW_64, 10, page(first + 30), 1, 64'd200);
        op.masked = 1'b1;
        for (int i = 0; i < VLEN; i++) op.mask[i] = i % 4 != 2;
        loads.push_back(op);
      end
      foreach (loads[i]) begin
        void'(send(env, loads[i]));
        expect_stop(loads[i], ANS_NONE);
      end

      // Each record frees in turn, so every load waits with its beats presented
      wait_held(env, loads[0], 40);
      env.sb.check(loads[0].beats_left == 1, $sformatf("%s: %0d of 1 beat left while the records are full",
                                                     loads[0].name(), loads[0].beats_left));
      $display("cycle %0d: %s waits with its beat held for %0d cycles; release the stores one by one", env.cycle,
               loads[0].name(), loads[0].beat_held);
      release_each(env, stores, 12);
      foreach (loads[i]) wait_done(env, loads[i]);

      // The strided load's beat queues behind eight index beats that wait for a walk held
      // behind the stores, so it may come after the transfer
      foreach (loads[i]) check_early(env, loads[i], i < 2);
    end
  endtask

  virtual function void extra_check(mau_env env);
    env.sb.check(env.vcu.early_held > 0, "no beat was held ahead of its instruction");
  endfunction
endclass

// A beat of a killed tag while no record owes beats: in the broadcast cycle, later in the drain
// window, in a window that a second broadcast extends, and after the window until a new broadcast
// names the tag again
class mau_i3_killed_beat_test extends mau_early_beat_test;
  `mau_register_test(mau_i3_killed_beat_test, "mau_i3_killed_beat")

  // Cycles in which a stray beat of a killed tag is presented, and whether it must be taken
  int stray_from = NEVER;
  int stray_to = NEVER;
  int window_last = NEVER;
  vcu_tag_t stray_tag;
  logic [VLEN-1:0] stray_data;
  int extra_kill_cycle = NEVER;
  vcu_tag_t extra_kill_tag;
  int rekill_cycle = NEVER;
  int broadcast_taken;
  int stray_taken;
  int stray_held;
  mau_op killed;

  virtual task run(mau_env env);
    mau_op stores[$];
    fill_records(env, stores, 0);
    for (int round = 0; round < 3; round++) begin
      mau_op younger;
      killed = round == 1 ? indexed_load(20 + round * 8, EEW_32, 30, 1'b1) : masked_load(20 + round * 8, EEW_32, 24);
      younger = indexed_load(24 + round * 8, EEW_16, 16);
      void'(send(env, killed));
      void'(send(env, younger));
      wait_held(env, killed, 10);

      // Kill both loads with the first beat on the port
      $display("cycle %0d: %s holds its beat; flush it and the load behind it", env.cycle, killed.name());
      env.vcu.flush_from = killed;
      env.vcu.flush_request = 1'b1;
      while (!killed.killed) env.wait_cycles(1);
      env.sb.check(!killed.accepted && !younger.accepted, "a killed load was taken");
      stray_tag = killed.tag;
      window_last = killed.kill_cycle + KILL_DRAIN - 1;

      // A second broadcast two cycles later, of a tag that nothing holds, restarts the window
      if (round == 2) begin
        extra_kill_tag = vcu_tag_t'(killed.tag + 4);
        extra_kill_cycle = killed.kill_cycle + 2;
        window_last = extra_kill_cycle + KILL_DRAIN - 1;
        foreach (env.vcu.all_ops[i])
          if (env.vcu.all_ops[i].tag == extra_kill_tag && !env.vcu.all_ops[i].killed
              && !(env.vcu.all_ops[i].retired && env.vcu.all_ops[i].accesses_left(env.cycle) == 0))
            env.sb.fail($sformatf("tag %0d for the second broadcast belongs to %s", extra_kill_tag,
                                  env.vcu.all_ops[i].name()));
      end

      // Stray beats of the killed tag inside the window, then one held for three cycles after it
      // until a broadcast names the tag again
      if (round > 0) begin
        stray_from = killed.kill_cycle + 1;
        rekill_cycle = window_last + 4;
        stray_to = rekill_cycle;
        stray_data = {VLEN / 32{$urandom()}};
      end
      while (env.cycle <= window_last + 4 + KILL_DRAIN) env.wait_cycles(1);
      stray_from = NEVER;
      stray_to = NEVER;
      extra_kill_cycle = NEVER;
      rekill_cycle = NEVER;
      env.wait_cycles(5);
    end
    $display("cycle %0d: release the stores", env.cycle);
    release_each(env, stores, 0);
  endtask

  virtual function void drive(mau_env env, ref mau_in_t in);
    if (env.cycle == extra_kill_cycle || env.cycle == rekill_cycle) begin
      in.kill_valid = 1'b1;
      in.kill_mask = '0;
      in.kill_mask[env.cycle == rekill_cycle ? stray_tag : extra_kill_tag] = 1'b1;
    end
    if (env.cycle >= stray_from && env.cycle <= stray_to && !in.opnd_valid) begin
      in.opnd_valid = 1'b1;
      in.opnd.tag = stray_tag;
      in.opnd.data = stray_data;
      env.vcu.foreign_beat = 1'b1;
    end
  endfunction

  virtual function void observe(mau_env env, mau_in_t in, mau_out_t out);
    bit taken = in.opnd_valid && out.opnd_ready;
    if (killed != null && env.cycle == killed.kill_cycle) begin
      env.sb.check(in.opnd_valid && in.opnd.tag == killed.tag,
                   $sformatf("no beat of %s on the port in its broadcast cycle", killed.name()));
      env.sb.check(taken, $sformatf("beat of %s not taken in its broadcast cycle", killed.name()));
      if (taken) broadcast_taken++;
    end
    if (env.vcu.foreign_beat && in.opnd_valid) begin
      if (env.cycle <= window_last || env.cycle == rekill_cycle) begin
        env.sb.check(taken, $sformatf("beat of tag %0d, killed in the window that ends in cycle %0d, not taken",
                                      in.opnd.tag, window_last));
        if (taken) stray_taken++;
      end else begin
        env.sb.check(!taken, $sformatf("beat of tag %0d taken %0d cycles after the window closed", in.opnd.tag,
                                       env.cycle - window_last));
        if (!taken) stray_held++;
      end
    end
  endfunction

  virtual function void extra_check(mau_env env);
    $display("stats: killed beats taken in the broadcast cycle %0d, later in the window %0d, held after it %0d",
             broadcast_taken, stray_taken, stray_held);
    env.sb.check(broadcast_taken == 3, $sformatf("%0d of 3 beats taken in their broadcast cycle", broadcast_taken));
    env.sb.check(stray_taken == 2 * (KILL_DRAIN - 1) + 4,
                 $sformatf("%0d of %0d stray beats taken inside a window", stray_taken, 2 * (KILL_DRAIN - 1) + 4));
    env.sb.check(stray_held == 6, $sformatf("%0d of 6 stray beats held after the window", stray_held));
  endfunction
endclass

// A beat of a live tag while no record owes beats waits for its record
class mau_i3_hold_early_beat_test extends mau_early_beat_test;
  `mau_register_test(mau_i3_hold_early_beat_test, "mau_i3_hold_early_beat")

  mau_op waiting;
  mau_op younger;
  int window_held;

  virtual task run(mau_env env);
    for (int round = 0; round < 3; round++) begin
      mau_op older;
      int first = round * 20;

      // An older load without beats walks on a slow page
      if (round == 1) begin
        env.map.set_delay(vpn(first + 10), 60);
        older = send(env, make(1'b0, MEM_STRIDED, EEW_64, 16, page(first + 10), 1, 64'd96));
        expect_stop(older, ANS_NONE);
        env.wait_intake(older);
      end

      // The instruction source holds the load off the port while its beats are presented
      env.vcu.hold_instr = 1'b1;
      waiting = round == 0 ? indexed_load(first, EEW_16, 40, 1'b1) : masked_load(first, EEW_8, 64);
      void'(send(env, waiting));
      expect_stop(waiting, ANS_NONE);
      if (round == 2) begin
        younger = indexed_load(first + 4, EEW_32, 20, 1'b1);
        void'(send(env, younger));
      end
      wait_held(env, waiting, round == 2 ? 10 : 30);

      // Kill the younger load, so that a window is open while the older beat is on the port
      if (round == 2) begin
        $display("cycle %0d: %s holds its beat; kill %s behind it", env.cycle, waiting.name(), younger.name());
        env.vcu.flush_from = younger;
        env.vcu.flush_request = 1'b1;
        while (!younger.killed) env.wait_cycles(1);
        while (env.cycle <= younger.kill_cycle + KILL_DRAIN + 2) env.wait_cycles(1);
      end
      if (round == 1)
        env.sb.check(!older.retired, $sformatf("%s finished before the beat was held", older.name()));
      env.sb.check(!waiting.accepted && waiting.first_beat_taken < 0,
                   $sformatf("%s taken %0d, beat taken in cycle %0d while the source held it", waiting.name(),
                             waiting.accepted, waiting.first_beat_taken));
      $display("cycle %0d: %s beat held %0d cycles; present the instruction", env.cycle, waiting.name(),
               waiting.beat_held);
      env.vcu.hold_instr = 1'b0;
      wait_done(env, waiting);
      if (round == 1) wait_done(env, older);
      check_early(env, waiting);
    end
  endtask

  virtual function void observe(mau_env env, mau_in_t in, mau_out_t out);
    if (younger != null && younger.killed && env.cycle >= younger.kill_cycle
        && env.cycle < younger.kill_cycle + KILL_DRAIN && in.opnd_valid && in.opnd.tag == waiting.tag
        && !out.opnd_ready)
      window_held++;
  endfunction

  virtual function void extra_check(mau_env env);
    env.sb.check(window_held == KILL_DRAIN, $sformatf("beat held in %0d of the %0d cycles of the drain window",
                                                     window_held, KILL_DRAIN));
  endfunction
endclass

// Ready in the broadcast cycle that kills the oldest owing record follows that record's buffer. It is
// low with the record's beat on the port and the index buffer full, and high with no beat and the buffers free.
class mau_i3_kill_cycle_ready_test extends mau_early_beat_test;
  `mau_register_test(mau_i3_kill_cycle_ready_test, "mau_i3_kill_cycle_ready")

  mau_op killed;
  bit full;
  bit held_before;
  int owed_before;
  int checked;

  virtual function void more_setup(mau_env env);
    env.knobs.opnd_gap_pct = 0;
  endfunction

  virtual task run(mau_env env);
    for (int round = 0; round < 4; round++) begin
      mau_op after;
      int still = 0;
      full = round < 2;

      // A full index buffer holds the next beat on the port, or the source holds the next beat back
      env.tlb.hold = full;
      killed = indexed_load(round * 10, EEW_64, 32);
      void'(send(env, killed));
      env.wait_intake(killed);
      for (int i = 0; i < 400 && still < 5; i++) begin
        int left = killed.beats_left;
        if (!full && killed.beats_left <= 6) break;
        env.wait_cycles(1);
        still = env.vcu.beat_presenting && killed.beats_left == left ? still + 1 : 0;
      end
      // Held beats leave the buffers free, so that only the killed record holds ready up
      env.vcu.hold_beats = !full;
      env.wait_cycles(full ? 2 : 20);
      $display("cycle %0d: %s owes %0d beats, %s; flush it", env.cycle, killed.name(), killed.beats_left,
               env.vcu.beat_presenting ? "one held on the port" : "none presented");
      env.vcu.flush_from = killed;
      env.vcu.flush_request = 1'b1;
      while (!killed.killed) env.wait_cycles(1);
      env.wait_cycles(KILL_DRAIN);
      env.vcu.hold_beats = 1'b0;
      env.tlb.hold = 1'b0;

      // The port serves the next instruction
      after = indexed_load(round * 10 + 5, EEW_16, 24, 1'b1);
      void'(send(env, after));
      expect_stop(after, ANS_NONE);
      wait_done(env, after);
    end
  endtask

  virtual function void observe(mau_env env, mau_in_t in, mau_out_t out);
    bit beat;
    bit expected;
    if (killed == null || !killed.accepted) return;
    beat = in.opnd_valid === 1'b1 && in.opnd.tag == killed.tag;

    // Note the beats owed and whether one waited on the port in the cycle before the broadcast
    if (env.cycle == killed.kill_cycle - 1) begin
      held_before = beat && out.opnd_ready === 1'b0;
      owed_before = killed.beats_left;
    end
    if (env.cycle != killed.kill_cycle) return;

    // Check the stimulus, then ready against the buffer
    checked++;
    expected = !full;
    $display("cycle %0d: broadcast of %s with %0d beats owed, beat %s, ready %b, expected %b", env.cycle,
             killed.name(), owed_before, beat ? "presented" : "none", out.opnd_ready, expected);
    env.sb.check(owed_before > 0, $sformatf("%s owes no beat in its broadcast cycle", killed.name()));
    if (full)
      env.sb.check(beat && held_before, $sformatf("%s: no beat waited on the port before its broadcast cycle",
                                                  killed.name()));
    else
      env.sb.check(in.opnd_valid !== 1'b1, $sformatf("a beat is presented in the broadcast cycle of %s",
                                                     killed.name()));
    env.sb.check(out.opnd_ready === expected,
                 $sformatf("o_opnd_ready %b in the broadcast cycle of %s, expected %b because the index buffer is %s",
                           out.opnd_ready, killed.name(), expected, full ? "full" : "free"));
  endfunction

  virtual function void extra_check(mau_env env);
    env.sb.check(checked == 4, $sformatf("%0d of 4 broadcast cycles seen", checked));
  endfunction
endclass
