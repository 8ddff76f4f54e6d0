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
