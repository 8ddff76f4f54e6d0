// Directed tests

// Base of the directed tests: no random stream and no random notices
class issue_directed_test extends issue_test;
  virtual function void configure(issue_env env);
    env.knobs.random_traffic = 1'b0;
    env.knobs.empty_pct = 0;
    setup(env);
  endfunction

  virtual function void setup(issue_env env);
  endfunction

  function issue_instr make(op_class_e fu, eew_e eew, int evl, int vstart = 0, int nf = 1, bit masked = 1'b0);
    issue_instr instr = new();
    instr.fu = fu;
    instr.eew = eew;
    instr.evl = evl;
    instr.vstart = vstart;
    instr.nf = nf;
    instr.masked = masked;
    return instr;
  endfunction

  function void dst(issue_instr instr, dst_use_e kind, int base, int count, eew_e eew);
    instr.dst.kind = kind;
    instr.dst.base = vreg_t'(base);
    instr.dst.count = COUNT_W'(count);
    instr.dst.eew = eew;
  endfunction

  function void src(issue_instr instr, int slot, src_use_e kind, int base, int count, eew_e eew);
    instr.src[slot].kind = kind;
    instr.src[slot].base = vreg_t'(base);
    instr.src[slot].count = COUNT_W'(count);
    instr.src[slot].eew = eew;
  endfunction

  function issue_instr send(issue_env env, issue_instr instr, string note = "");
    instr.note = note;
    instr.build();
    $display("cycle %0d: send %s: %s", env.cycle, instr.name(), instr.shape_text());
    return env.send(instr);
  endfunction

  task wait_all(issue_env env, issue_instr instrs[$]);
    foreach (instrs[i]) env.wait_done(instrs[i]);
  endtask
endclass

// Kills that name the instruction in the dispatch stage, alone or with older ones
class issue_kill_staged_test extends issue_test;
  `issue_register_test(issue_kill_staged_test, "kill_staged")

  virtual function void configure(issue_env env);
    env.knobs.num_instrs = 300;
    env.knobs.dispatch_gap_pct = urange(0, 30);
    env.knobs.phantom_pct = 70;
  endfunction

  virtual task run(issue_env env);
    int rounds = 0;
    while (env.source_left()) begin
      env.wait_cycles(urange(3, 40));
      if (!env.source_left()) break;
      env.vcu.force_kill_from = env.cycle + 1;
      env.vcu.force_kill = 1'b1;
      while (env.vcu.force_kill) env.wait_cycles(1);
      rounds++;
      if (rounds % 10 == 0) $display("cycle %0d: %0d kills, %0d of the staged dispatch", env.cycle, rounds,
                                     env.vcu.staged_kills);
    end
  endtask

  virtual function void final_check(issue_env env);
    $display("kills %0d, staged instructions killed %0d", env.vcu.kills_sent, env.vcu.staged_kills);
    env.sb.check(env.vcu.staged_kills >= 20, $sformatf("only %0d kills of a staged dispatch", env.vcu.staged_kills));
  endfunction
endclass

// A dispatch in the first cycle after each reset
class issue_reset_first_cycle_test extends issue_directed_test;
  `issue_register_test(issue_reset_first_cycle_test, "reset_first_cycle")

  virtual function void setup(issue_env env);
    env.fast_ports();
  endfunction

  virtual task run(issue_env env);
    int worst = -1;
    for (int round = 0; round < 12; round++) begin
      issue_instr instr;
      int reset_end;
      env.assert_reset(urange(1, 3));
      instr = make(op_class_e'(round % NUM_FUS), eew_e'(round % 4), urange(1, 64 >> (round % 4)));
      if (instr.fu == FU_STORE) src(instr, round % 3, SRC_STEP, 8, 0, instr.eew);
      else dst(instr, DST_STEP, 8, 0, instr.eew);
      if (instr.fu == FU_LOAD) instr.masked = round % 2;
      instr.evl = min2(instr.evl, reg_elems(instr.eew));
      void'(send(env, instr, "first cycle after reset"));
      while (env.reset_left > 0) env.wait_cycles(1);
      reset_end = env.cycle;
      env.wait_done(instr);
      env.sb.check(instr.dispatch_cycle == reset_end,
                   $sformatf("%s dispatched in cycle %0d, reset ended before %0d", instr.name(), instr.dispatch_cycle,
                             reset_end));
      worst = max2(worst, instr.first_present - instr.dispatch_cycle);
      env.wait_cycles(urange(0, 5));
    end
    $display("figure: dispatch in the first cycle after reset to its first step: at most %0d cycles (target 3)", worst);
    env.sb.check(worst <= 3 && worst >= 0, $sformatf("first step %0d cycles after the dispatch", worst));
  endtask
endclass

// A trap at each element of a presented step of an LMUL 8 load
class issue_stop_presented_test extends issue_directed_test;
  `issue_register_test(issue_stop_presented_test, "stop_presented")

  virtual function void setup(issue_env env);
    env.fast_ports();
  endfunction

  virtual task run(issue_env env);
    for (int round = 0; round < 24; round++) begin
      issue_instr load = make(FU_LOAD, EEW_32, 64, round % 3 == 2 ? 5 : 0);
      issue_instr reader = make(FU_ALU, EEW_32, 64);
      int elem;
      dst(load, DST_STEP, 8, 3, EEW_32);
      dst(reader, DST_STEP, 16, 3, EEW_32);
      src(reader, 1, SRC_STEP, 8, 3, EEW_32);
      env.fus[FU_LOAD].ready_low_until = env.cycle + 1000;
      void'(send(env, load, "held at the port"));
      void'(send(env, reader, "reads the load"));
      env.wait_dispatched(reader);
      env.wait_cycles(urange(4, 8));

      // Release a few steps, then stop at or below the presented one
      env.fus[FU_LOAD].ready_low_until = env.cycle + urange(0, 3);
      env.wait_cycles(urange(0, 4));
      elem = min2(63, load.accept * 8 + urange(-8, 8));
      elem = max2(elem, env.vcu.stop_floor(load));
      env.vcu.force_trap_instr = load;
      env.vcu.force_trap_elem = elem;
      env.vcu.force_trap_kind = round % 4 == 3 && elem > 0 ? ANS_TRIM : ANS_TRAP;
      env.vcu.force_trap = 1'b1;
      env.fus[FU_LOAD].ready_low_until = round % 2 ? env.cycle + 2 : -1;
      wait_all(env, '{load, reader});
      $display("cycle %0d: load stopped at %0d with %0d of %0d steps below", env.cycle, elem, load.end_step,
               load.steps.size());
    end
  endtask
endclass

// Traps, trims and interrupt stops at vstart of loads, stores and segments, with vstart inside a
// group and on a group boundary. The VCU sends an interrupt stop at vstart only together with a
// kill of the point, but the block's stop rule covers it alone as well.
class issue_stop_at_vstart_test extends issue_directed_test;
  `issue_register_test(issue_stop_at_vstart_test, "stop_at_vstart")

  string targets[4] = '{"load", "store", "segment load", "segment store"};
  int kept_rounds;
  int empty_rounds;
  int stuck_rounds;

  // Every round runs even when earlier rounds fail
  virtual function void setup(issue_env env);
    env.fast_ports();
    env.knobs.max_errors = 400;
    env.sb.max_printed = 400;
  endfunction

  virtual task run(issue_env env);
    for (int pass = 0; pass < 2; pass++)
      for (int boundary = 0; boundary < 2; boundary++)
        for (int target = 0; target < 4; target++)
          for (int variant = 0; variant < 3; variant++) one_round(env, pass, boundary, target, variant);
    $display("%0d rounds kept the group that holds vstart and retired, %0d of them with nothing to write; %0d rounds did not retire",
             kept_rounds, empty_rounds, stuck_rounds);
  endtask

  // One memory instruction stopped once; pass 1 lets the FU take steps before the stop
  task one_round(issue_env env, int pass, int boundary, int target, int variant);
    bit store = target % 2 == 1;
    int nf = target >= 2 ? 3 : 1;
    eew_e eew = (pass + target) % 2 ? EEW_16 : EEW_32;
    int elems = reg_elems(eew);
    int first = boundary ? 1 : urange(0, 1);
    int vstart = first * elems + (boundary ? 0 : urange(1, elems - 1));
    int evl = urange(max2(vstart + 1, elems + 1), 2 * elems);
    int stop = vstart;
    int kept;
    string what;
    issue_instr instr = make(store ? FU_STORE : FU_LOAD, eew, evl, vstart, nf, !store && variant == 1);

    // Operands over two registers a field
    if (store) src(instr, variant, SRC_STEP, 16, 1, eew);
    else dst(instr, DST_STEP, 8, 1, eew);
    if (pass == 1) instr.fixed_latency = 30;
    if (pass == 0) env.fus[instr.fu].ready_low_until = env.cycle + 1000;
    void'(send(env, instr, "stopped at vstart"));
    env.wait_dispatched(instr);
    env.wait_cycles(urange(2, 5));

    // Trap at vstart, trim at vstart for loads or an interrupt inside the group for stores, and
    // an interrupt at vstart
    if (variant == 1 && store) stop = boundary ? vstart + urange(1, elems - 1) : urange(vstart + 1, (first + 1) * elems);
    stop = min2(stop, evl - 1);
    if (variant == 2 || (variant == 1 && store)) begin
      what = "interrupt";
      env.vcu.force_irq_instr = instr;
      env.vcu.force_irq_elem = stop;
      env.vcu.force_irq_variant = 3;
      env.vcu.force_irq = 1'b1;
      while (env.vcu.force_irq) env.wait_cycles(1);
    end else begin
      what = variant == 1 ? "trim" : "trap";
      env.vcu.force_trap_instr = instr;
      env.vcu.force_trap_elem = stop;
      env.vcu.force_trap_kind = variant == 1 ? ANS_TRIM : ANS_TRAP;
      env.vcu.force_trap = 1'b1;
      while (env.vcu.force_trap) env.wait_cycles(1);
    end

    // Keep the step waiting at the port through the stop, then let it go
    env.wait_cycles(urange(1, 3));
    env.fus[instr.fu].ready_low_until = env.cycle + urange(0, 3);
    for (int waited = 0; waited < 300 && !finished(instr); waited++) env.wait_cycles(1);

    // The group that holds vstart keeps its steps when it starts below the stop
    kept = stop > first * elems ? nf : 0;
    if (!finished(instr)) begin
      env.sb.fail($sformatf("%s %s %s at %0d, vstart %0d: not retired 300 cycles after the stop, reset to go on",
                            targets[target], what, instr.name(), stop, vstart));
      stuck_rounds++;
      recover(env);
      return;
    end
    $display("cycle %0d: %s %s at %0d of %s, vstart %0d, group %0d from %0d: %0d steps kept (%0d expected), %s", env.cycle,
             targets[target], what, stop, instr.name(), vstart, first, first * elems, instr.end_step, kept,
             instr.retire_cycle < NEVER ? $sformatf("retired in cycle %0d", instr.retire_cycle) : "not retired");
    env.sb.check(instr.retire_cycle < NEVER && instr.vcu_kill_cycle == NEVER,
                 $sformatf("%s stopped at %0d did not retire", instr.name(), stop));
    env.sb.check(instr.end_step == kept && instr.accept >= kept,
                 $sformatf("%s stopped at %0d: %0d steps issued, %0d expected", instr.name(), stop, instr.accept, kept));
    for (int i = 0; i < kept; i++)
      env.sb.check(instr.reported[i], $sformatf("%s: kept step %0d never completed", instr.name(), i));
    if (kept > 0) kept_rounds++;
    if (kept > 0 && stop <= vstart) empty_rounds++;
    env.wait_idle();
  endtask

  function bit finished(issue_instr instr);
    return instr.retire_cycle < NEVER || instr.vcu_kill_cycle < NEVER || instr.reset_lost;
  endfunction

  // A stuck round is reset away, so that every later round still runs
  task recover(issue_env env);
    env.assert_reset(2);
    while (env.reset_left > 0) env.wait_cycles(1);
    env.wait_cycles(1);
    foreach (env.fus[f]) env.fus[f].ready_low_until = -1;
    env.wait_idle();
  endtask
endclass

// Notices that name no instruction in the block, and stops that name the staged dispatch, all of
// which the block ignores
class issue_stray_notices_test extends issue_test;
  `issue_register_test(issue_stray_notices_test, "stray_notices")

  string names[5] = '{"kill", "trap or trim", "interrupt stop", "retire record", "stop of the staged dispatch"};
  int sent[5];
  int next_variant;
  int next_at = 20;

  // Widening and narrowing shapes are left out, so that their step fields do not hide how the
  // notices are handled
  virtual function void configure(issue_env env);
    env.knobs.num_instrs = 500;
    env.knobs.flush_pm = 8;
    env.knobs.phantom_pct = 40;
    env.knobs.weight_width = 0;
    env.refm.strays_allowed = 1'b1;
  endfunction

  // A tag with no instruction in the block or the VCU, and none dispatched or retired now
  function int free_tag(issue_env env, issue_in_t in);
    int tags[$];
    for (int tag = 0; tag < NUM_ENTRIES; tag++) begin
      bit busy = env.vcu.tag_busy(tag) || (in.disp_valid && int'(in.disp.tag) == tag)
          || (in.ret_valid && int'(in.ret.tag) == tag);
      foreach (env.refm.instrs[i])
        if (int'(env.refm.instrs[i].tag) == tag && !env.refm.instrs[i].dead(env.cycle)) busy = 1'b1;
      if (!busy) tags.push_back(tag);
    end
    return tags.size() == 0 ? -1 : tags[urange(0, tags.size() - 1)];
  endfunction

  virtual function void drive(issue_env env, ref issue_in_t in);
    int variant = next_variant;
    int tag = free_tag(env, in);
    if (env.cycle < next_at || !env.source_left()) return;
    case (variant)
      0: begin
        if (tag < 0) return;
        if (!in.kill_valid) in.kill_mask = '0;
        in.kill_mask[tag] = 1'b1;
        in.kill_valid = 1'b1;
      end
      1: begin
        if (tag < 0 || in.ans_event_valid) return;
        in.ans_event_valid = 1'b1;
        in.ans_event = random_answer_t();
        in.ans_event.kind = chance(50) ? ANS_TRAP : ANS_TRIM;
        in.ans_event.tag = vcu_tag_t'(tag);
      end
      2: begin
        if (tag < 0 || in.irq_accept_valid) return;
        in.irq_accept_valid = 1'b1;
        in.irq_accept = random_irq_accept_t();
        in.irq_accept.after = 1'b0;
        in.irq_accept.idle = 1'b0;
        in.irq_accept.tag = vcu_tag_t'(tag);
      end
      3: begin
        issue_instr live = null;
        if (in.ret_valid) return;
        foreach (env.vcu.entries[i]) if (env.vcu.entries[i].dispatch_cycle < env.cycle - 1) live = env.vcu.entries[i];
        in.ret = random_retire_t();
        if (live != null && chance(50)) begin
          in.ret.tag = live.tag;
          in.ret.stag = scalar_tag_t'(live.stag + 1);
          foreach (env.refm.instrs[i])
            if (env.refm.instrs[i].tag == in.ret.tag && env.refm.instrs[i].stag == in.ret.stag) return;
        end else if (tag >= 0) in.ret.tag = vcu_tag_t'(tag);
        else return;
        in.ret_valid = 1'b1;
      end
      default: begin
        issue_instr staged = env.vcu.last_dispatched;
        if (staged == null || staged.dispatch_cycle != env.cycle - 1 || staged.vcu_kill_cycle < NEVER
            || staged.steps.size() == 0 || in.kill_valid || in.ans_event_valid || in.irq_accept_valid)
          return;
        foreach (env.refm.instrs[i])
          if (env.refm.instrs[i] != staged && env.refm.instrs[i].tag == staged.tag && !env.refm.instrs[i].dead(env.cycle))
            return;
        if (chance(50)) begin
          in.ans_event_valid = 1'b1;
          in.ans_event = random_answer_t();
          in.ans_event.kind = ANS_TRAP;
          in.ans_event.tag = staged.tag;
          in.ans_event.vstart = VSTART_W'(staged.vstart);
        end else begin
          in.irq_accept_valid = 1'b1;
          in.irq_accept = random_irq_accept_t();
          in.irq_accept.after = 1'b0;
          in.irq_accept.idle = 1'b0;
          in.irq_accept.tag = staged.tag;
          in.irq_accept.vstart = VSTART_W'(staged.vstart);
        end
        env.coverage.event_cg.sample(issue_coverage::EVENT_STOP_STAGED);
      end
    endcase
    if (variant < 4) env.coverage.event_cg.sample(issue_coverage::EVENT_STRAY_NOTICE);
    sent[variant]++;
    next_variant = (variant + 1) % 5;
    next_at = env.cycle + urange(5, 30);
    if ((sent[0] + sent[1] + sent[2] + sent[3] + sent[4]) % 20 == 0)
      $display("cycle %0d: stray notices %0d/%0d/%0d/%0d/%0d", env.cycle, sent[0], sent[1], sent[2], sent[3], sent[4]);
  endfunction

  virtual function void final_check(issue_env env);
    for (int v = 0; v < 5; v++) begin
      $display("stray notices, %s: %0d", names[v], sent[v]);
      env.sb.check(sent[v] >= 5, $sformatf("only %0d of %s sent", sent[v], names[v]));
    end
  endfunction
endclass

// Each hold kind on each FU's next step, behind one slow older instruction on another FU
class issue_hold_kinds_test extends issue_directed_test;
  `issue_register_test(issue_hold_kinds_test, "hold_kinds")

  string kinds[3] = '{"read after write", "write after write", "write after read"};

  virtual function void setup(issue_env env);
    env.fast_ports();
  endfunction

  virtual task run(issue_env env);
    for (int round = 0; round < 2; round++)
      for (int fu = 0; fu < NUM_FUS; fu++)
        for (int kind = 0; kind < 3; kind++)
          if (fu != FU_STORE || kind == 0) one_pair(env, op_class_e'(fu), kind);
  endtask

  // The older instruction writes or reads the register that the younger one needs
  task one_pair(issue_env env, op_class_e fu, int kind);
    op_class_e other = fu == FU_MAC ? FU_ALU : FU_MAC;
    int reg_num = fu == FU_LOAD && kind == 0 ? 0 : 4;
    issue_instr older = make(other, EEW_32, 8);
    issue_instr younger = make(fu, EEW_32, 8, 0, 1, fu == FU_LOAD && kind == 0);
    int release_cycle;
    if (kind == 2) begin
      dst(older, DST_STEP, 12, 0, EEW_32);
      src(older, 0, SRC_STEP, reg_num, 0, EEW_32);
      env.fus[other].ready_low_until = env.cycle + 1000;
    end else begin
      dst(older, DST_STEP, reg_num, 0, EEW_32);
      older.fixed_latency = urange(6, 12);
    end

    // Reader or writer of the register on the FU under test
    case (fu)
      FU_LOAD: if (kind == 0) dst(younger, DST_STEP, 8, 0, EEW_32); else dst(younger, DST_STEP, reg_num, 0, EEW_32);
      FU_STORE: src(younger, 1, SRC_STEP, reg_num, 0, EEW_32);
      default: begin
        if (kind == 0) begin
          dst(younger, DST_STEP, 16, 0, EEW_32);
          src(younger, 2, SRC_STEP, reg_num, 0, EEW_32);
        end else dst(younger, DST_STEP, reg_num, 0, EEW_32);
        if (fu == FU_PERM && kind == 0) src(younger, 2, SRC_WHOLE, reg_num, 0, EEW_32);
      end
    endcase
    void'(send(env, older, "slow"));
    void'(send(env, younger, kinds[kind]));
    env.wait_dispatched(younger);
    env.wait_cycles(urange(6, 10));
    env.fus[other].ready_low_until = env.cycle;
    wait_all(env, '{older, younger});
    env.wait_idle();
    release_cycle = kind == 2 ? older.take_cycle[0] : older.report_cycle[0];
    $display("cycle %0d: %s FU, %s of v%0d: released in cycle %0d, step in %0d", env.cycle, fu.name(), kinds[kind],
             reg_num, release_cycle, younger.first_present);
    env.sb.check(younger.first_present > release_cycle,
                 $sformatf("%s step of %s in cycle %0d, not after cycle %0d", fu.name(), kinds[kind],
                           younger.first_present, release_cycle));
  endtask
endclass

// Malformed shapes whose steps have all left: the eight offset registers of the destination stay
// in W until the retire record frees them, and those of a source leave R with the last step
class issue_malformed_hold_test extends issue_directed_test;
  `issue_register_test(issue_malformed_hold_test, "malformed_hold")

  string shapes[3] = '{"more than eight groups", "segment load past eight", "segment store past eight"};
  string kinds[3] = '{"read after write", "write after write", "write after read"};

  virtual function void setup(issue_env env);
    env.fast_ports();
  endfunction

  virtual task run(issue_env env);
    $assertoff(0, tb_issue.dut);
    for (int round = 0; round < 2; round++)
      for (int shape = 0; shape < 3; shape++)
        for (int kind = 0; kind < 3; kind++)
          if (shape == 0 || (shape == 1 && kind < 2) || (shape == 2 && kind == 2)) one_pair(env, shape, kind);
    $asserton(0, tb_issue.dut);
  endtask

  task one_pair(issue_env env, int shape, int kind);
    issue_instr older;
    issue_instr younger = make(FU_MAC, EEW_32, 8);
    int target = 8 + urange(0, 7);

    // Older shape: steps that cover v8..v15 as sources or v16..v23 as destinations
    case (shape)
      0: begin
        older = make(FU_ALU, EEW_64, urange(33, 44));
        dst(older, DST_STEP, 16, 0, EEW_64);
        src(older, 1, SRC_STEP, 8, 0, EEW_64);
      end
      1: begin
        older = make(FU_LOAD, EEW_32, 16, 0, 5);
        dst(older, DST_STEP, 16, 1, EEW_32);
      end
      default: begin
        older = make(FU_STORE, EEW_32, 16, 0, 5);
        src(older, 0, SRC_STEP, 8, 1, EEW_32);
      end
    endcase

    // Younger step on another FU on one of the held registers
    if (kind == 2) dst(younger, DST_STEP, target, 0, EEW_32);
    else begin
      target += 8;
      if (kind == 0) begin
        dst(younger, DST_STEP, 28, 0, EEW_32);
        src(younger, 0, SRC_STEP, target, 0, EEW_32);
      end else dst(younger, DST_STEP, target, 0, EEW_32);
    end
    env.vcu.retire_hold_until = env.cycle + urange(25, 35);
    void'(send(env, older, shapes[shape]));
    void'(send(env, younger, kinds[kind]));
    wait_all(env, '{older, younger});
    env.wait_idle();
    $display("cycle %0d: %s, %s of v%0d: last step taken in %0d, freed in %0d, younger step in %0d", env.cycle,
             shapes[shape], kinds[kind], target, older.take_cycle[$], older.free_cycle, younger.first_present);
    env.sb.check(older.malformed, $sformatf("%s is not malformed: %s", older.name(), older.shape_text()));
    if (kind == 2)
      env.sb.check(younger.first_present > older.take_cycle[$],
                   $sformatf("%s of v%0d behind %s: step in cycle %0d, not after the last step in %0d", kinds[kind],
                             target, shapes[shape], younger.first_present, older.take_cycle[$]));
    else
      env.sb.check(younger.first_present > older.free_cycle,
                   $sformatf("%s of v%0d behind %s: step in cycle %0d, not after the record in %0d", kinds[kind],
                             target, shapes[shape], younger.first_present, older.free_cycle));
  endtask
endclass

// A masked indexed store whose index range runs past index group 7, so that its wrapped read of
// index group 8 reads v0 again after the mask read, and a younger ALU write of v0 behind it
class issue_malformed_index_wrap_test extends issue_directed_test;
  `issue_register_test(issue_malformed_index_wrap_test, "malformed_index_wrap")

  // Mask read first, then index groups 3 to 10 from v3 up, wrapping onto v0 at group 8
  localparam int WRAP_READ = 6;

  issue_instr store;
  int wrap_read_cycle = NEVER;
  bit asserts_off;
  bit shape_error_seen;

  virtual function void setup(issue_env env);
    env.fast_ports();
  endfunction

  virtual task run(issue_env env);
    issue_instr writer;
    vreg_t want[$] = '{0, 3, 4, 5, 6, 7, 0, 1, 2};

    // Turn the block's assertions off for the shape error only, so that its read checks still
    // watch the wrapped read
    $assertoff(0, tb_issue.dut);
    asserts_off = 1'b1;
    store = make(FU_STORE, EEW_8, 98, 25, 1, 1'b1);
    src(store, 0, SRC_STEP, 16, 2, EEW_8);
    src(store, 2, SRC_INDEX, 0, 3, EEW_32);
    writer = make(FU_ALU, EEW_8, 32);
    dst(writer, DST_STEP, 0, 0, EEW_8);
    src(writer, 0, SRC_STEP, 20, 0, EEW_8);
    writer.fixed_latency = 1;

    // Keep the store in the block until its reads are made, because a retired instruction holds
    // nothing and the write of v0 would then be legal
    env.vcu.retire_hold_until = env.cycle + 1000;
    void'(send(env, store, "index groups 3 to 12"));
    void'(send(env, writer, "writes v0"));
    wait_all(env, '{store, writer});
    env.wait_idle();

    // Check the setup
    env.sb.check(store.malformed && !store.well_formed,
                 $sformatf("%s is not malformed: %s", store.name(), store.shape_text()));
    begin
      bit same = store.reads.size() == want.size();
      foreach (want[i]) if (same && store.reads[i] !== want[i]) same = 1'b0;
      env.sb.check(same, $sformatf("model: reads of %s are not the mask read and v3..v7, v0, v1, v2", store.name()));
    end
    env.sb.check(env.seen_errors[IERR_SHAPE] === 1'b1, "IERR_SHAPE never set");
    env.sb.check(wrap_read_cycle < NEVER, "the read of v0 for index group 8 was never made");
    env.sb.check(store.free_cycle > wrap_read_cycle,
                 $sformatf("%s freed in cycle %0d, before its read of v0 for index group 8", store.name(),
                           store.free_cycle));
    env.sb.check(writer.take_cycle.size() == 1, $sformatf("%s took %0d steps, not one", writer.name(),
                                                          writer.take_cycle.size()));

    // Check the write after read hold
    $display("cycle %0d: mask read of v0, then v0 for index group 8 in cycle %0d; ALU step writing v0 presented in %0d, store retired in %0d",
             env.cycle, wrap_read_cycle, writer.first_present, store.retire_cycle);
    env.sb.check(writer.first_present > wrap_read_cycle,
                 $sformatf("ALU step writing v0 presented in cycle %0d, not after the read of v0 for index group 8 in %0d",
                           writer.first_present, wrap_read_cycle));
  endtask

  // Drive the operand ready high in 3 of every 10 cycles from a fixed pattern, so that the beat
  // buffer holds the wrapped read back for the same cycles on every seed and in both simulators
  virtual function void drive(issue_env env, ref issue_in_t in);
    in.opnd_ready = (env.cycle % 10) inside {2, 5, 8};
  endfunction

  virtual function void observe(issue_env env, issue_in_t in, issue_out_t out);
    if (store == null || in.rst_n !== 1'b1) return;

    // Turn the assertions back on in the cycle after the shape error shows
    if (asserts_off && env.seen_errors[IERR_SHAPE] === 1'b1) begin
      if (shape_error_seen) begin
        $asserton(0, tb_issue.dut);
        asserts_off = 1'b0;
        $display("cycle %0d: block assertions on again", env.cycle);
      end
      shape_error_seen = 1'b1;
    end

    // Find the wrapped read of v0 and let the store retire
    if (env.refm.read_job == store && store.next_read == WRAP_READ + 1 && out.rf_read_reg === vreg_t'(0)) begin
      wrap_read_cycle = env.cycle;
      $display("cycle %0d: read of v0 for index group 8 of %s", env.cycle, store.name());
    end
    if (store.next_read >= store.reads.size() && env.vcu.retire_hold_until > env.cycle)
      env.vcu.retire_hold_until = env.cycle;
  endfunction
endclass
