// Timing figure tests

class issue_figure_test extends issue_directed_test;
  virtual function void setup(issue_env env);
    env.fast_ports();
  endfunction
endclass

// Five streams with no holds, every FU ready, and a stream of operand beats
class issue_fig_stream_test extends issue_figure_test;
  `issue_register_test(issue_fig_stream_test, "fig_stream")

  int take_cycles[NUM_FUS][$];
  int beat_cycles[$];
  int all_five;

  virtual task run(issue_env env);
    issue_instr instrs[$];
    string names[NUM_FUS] = '{"load", "store", "multiply-add", "integer", "permute"};
    bit pass = 1'b1;
    for (int i = 0; i < 12; i++)
      for (int f = 0; f < NUM_FUS; f++) begin
        issue_instr instr = make(op_class_e'(f), EEW_8, 256, 0, 1, f == FU_LOAD);
        case (f)
          FU_LOAD: begin
            dst(instr, DST_STEP, 8, 3, EEW_8);
            src(instr, 2, SRC_INDEX, 16, 3, EEW_8);
          end
          FU_STORE: src(instr, 0, SRC_STEP, 24, 3, EEW_8);
          FU_MAC: src(instr, 1, SRC_STEP, 24, 3, EEW_8);
          FU_ALU: src(instr, 0, SRC_WHOLE, 24, 3, EEW_8);
          default: src(instr, 2, SRC_STEP, 16, 3, EEW_8);
        endcase
        instrs.push_back(send(env, instr, "no hold"));
      end
    wait_all(env, instrs);
    env.wait_idle();

    // One step a cycle on each FU from its first step to its last
    for (int f = 0; f < NUM_FUS; f++) begin
      int span = take_cycles[f][$] - take_cycles[f][0] + 1;
      $display("figure: %s FU: %0d steps in %0d cycles from its first step to its last (target one a cycle)", names[f],
               take_cycles[f].size(), span);
      if (take_cycles[f].size() != span) pass = 1'b0;
    end
    $display("figure: cycles with a step taken on all five FUs at once: %0d", all_five);
    begin
      int span = beat_cycles[$] - beat_cycles[0] + 1;
      $display("figure: %0d operand beats in %0d cycles from the first to the last (target one a cycle)",
               beat_cycles.size(), span);
      if (beat_cycles.size() != span) pass = 1'b0;
    end
    env.sb.check(pass, "a stream with no holds left an idle cycle");
    env.sb.check(all_five > 0, "the five FUs never took a step in one cycle");
  endtask

  virtual function void observe(issue_env env, issue_in_t in, issue_out_t out);
    int count = 0;
    if (in.rst_n !== 1'b1) return;
    for (int f = 0; f < NUM_FUS; f++)
      if (out.step_valid[f] === 1'b1 && in.step_ready[f] === 1'b1) begin
        take_cycles[f].push_back(env.cycle);
        count++;
      end
    if (count == NUM_FUS) all_five++;
    if (out.opnd_valid === 1'b1 && in.opnd_ready === 1'b1) beat_cycles.push_back(env.cycle);
  endfunction
endclass

// Dispatch into an idle block to the first step of every kind of shape
class issue_fig_dispatch_test extends issue_figure_test;
  `issue_register_test(issue_fig_dispatch_test, "fig_dispatch")

  virtual task run(issue_env env);
    int worst = -1;
    env.knobs.vstart_pct = 20;
    env.knobs.empty_pct = 0;
    env.knobs.masked_pct = 30;
    env.knobs.segment_pct = 30;
    for (int round = 0; round < 60; round++) begin
      issue_instr instr = env.source.make_kind(issue_kind_e'(round % (NUM_KINDS - 1)));
      if (instr == null || instr.steps.size() == 0) continue;
      void'(env.send(instr));
      env.wait_done(instr);
      env.wait_idle();
      $display("cycle %0d: %s dispatched in %0d, first step in %0d", env.cycle, instr.name(), instr.dispatch_cycle,
               instr.first_present);
      worst = max2(worst, instr.first_present - instr.dispatch_cycle);
    end
    $display("figure: dispatch of an instruction with no hold to its first step: at most %0d cycles (target 3)", worst);
    env.sb.check(worst >= 0 && worst <= 3, $sformatf("first step %0d cycles after the dispatch", worst));
  endtask
endclass

// Completion report that clears the last register a step waits for, to that step
class issue_fig_completion_test extends issue_figure_test;
  `issue_register_test(issue_fig_completion_test, "fig_completion")

  virtual task run(issue_env env);
    int worst = -1;
    string names[6] = '{"read after write", "write after write", "mask v0 after a compare", "reduction result",
                        "whole group after one register", "segment field"};
    for (int round = 0; round < 24; round++) begin
      int variant = round % 6;
      issue_instr writer;
      issue_instr waiter;
      int latency;
      case (variant)
        0, 1: begin
          writer = make(FU_MAC, EEW_32, 8);
          dst(writer, DST_STEP, 4, 0, EEW_32);
          src(writer, 0, SRC_STEP, 20, 0, EEW_32);
          waiter = make(FU_ALU, EEW_32, 8);
          if (variant == 0) begin
            dst(waiter, DST_STEP, 12, 0, EEW_32);
            src(waiter, 1, SRC_STEP, 4, 0, EEW_32);
          end else dst(waiter, DST_STEP, 4, 0, EEW_32);
        end
        2: begin
          writer = make(FU_ALU, EEW_16, 16);
          dst(writer, DST_MASK, 0, 0, EEW_8);
          src(writer, 0, SRC_STEP, 20, 0, EEW_16);
          waiter = make(FU_MAC, EEW_16, 16, 0, 1, 1'b1);
          dst(waiter, DST_STEP, 12, 0, EEW_16);
          src(waiter, 2, SRC_STEP, 22, 0, EEW_16);
        end
        3: begin
          writer = make(FU_PERM, EEW_32, 32);
          dst(writer, DST_END, 4, 0, EEW_32);
          src(writer, 0, SRC_STEP, 24, 2, EEW_32);
          src(writer, 1, SRC_FIRST, 5, 0, EEW_32);
          waiter = make(FU_ALU, EEW_32, 8);
          dst(waiter, DST_STEP, 12, 0, EEW_32);
          src(waiter, 2, SRC_STEP, 4, 0, EEW_32);
        end
        4: begin
          writer = make(FU_MAC, EEW_32, 8);
          dst(writer, DST_STEP, 6, 0, EEW_32);
          waiter = make(FU_PERM, EEW_32, 32);
          dst(waiter, DST_STEP, 8, 2, EEW_32);
          src(waiter, 0, SRC_WHOLE, 4, 2, EEW_32);
        end
        default: begin
          writer = make(FU_LOAD, EEW_16, 16, 0, 3);
          dst(writer, DST_STEP, 10, 0, EEW_16);
          waiter = make(FU_ALU, EEW_16, 16);
          dst(waiter, DST_STEP, 20, 0, EEW_16);
          src(waiter, 0, SRC_STEP, 12, 0, EEW_16);
        end
      endcase
      latency = urange(8, 20);
      writer.fixed_latency = latency;
      void'(send(env, writer, "slow writer"));
      void'(send(env, waiter, names[variant]));
      wait_all(env, '{writer, waiter});
      env.wait_idle();
      begin
        int cleared = writer.end_dst() ? writer.last_report : writer.report_cycle[writer.steps.size() - 1];
        int gap = waiter.first_present - cleared;
        $display("cycle %0d: %s: report in cycle %0d, step in %0d", env.cycle, names[variant], cleared,
                 waiter.first_present);
        env.sb.check(gap > 0, $sformatf("%s: step in cycle %0d, before the report in %0d", names[variant],
                                        waiter.first_present, cleared));
        worst = max2(worst, gap);
      end
    end
    $display("figure: completion report that clears the last register to the held step: at most %0d cycles (target 3)",
             worst);
    env.sb.check(worst <= 3, $sformatf("held step %0d cycles after the report", worst));
  endtask
endclass

// Older reader's step taken to the held writer's step
class issue_fig_war_test extends issue_figure_test;
  `issue_register_test(issue_fig_war_test, "fig_war")

  virtual task run(issue_env env);
    int worst = -1;
    string names[4] = '{"per-step source", "whole group, with the last step", "mask v0", "first step only"};
    for (int round = 0; round < 20; round++) begin
      int variant = round % 4;
      issue_instr reader;
      issue_instr writer;
      int release_step;
      case (variant)
        0: begin
          reader = make(FU_MAC, EEW_32, 8);
          dst(reader, DST_STEP, 12, 0, EEW_32);
          src(reader, 1, SRC_STEP, 5, 0, EEW_32);
          writer = make(FU_ALU, EEW_32, 8);
          dst(writer, DST_STEP, 5, 0, EEW_32);
        end
        1: begin
          reader = make(FU_MAC, EEW_32, 32);
          dst(reader, DST_STEP, 8, 2, EEW_32);
          src(reader, 0, SRC_WHOLE, 4, 2, EEW_32);
          writer = make(FU_ALU, EEW_32, 8);
          dst(writer, DST_STEP, 6, 0, EEW_32);
        end
        2: begin
          reader = make(FU_MAC, EEW_16, 32, 0, 1, 1'b1);
          dst(reader, DST_STEP, 12, 1, EEW_16);
          writer = make(FU_ALU, EEW_16, 16);
          dst(writer, DST_MASK, 0, 0, EEW_8);
          src(writer, 0, SRC_STEP, 20, 0, EEW_16);
        end
        default: begin
          reader = make(FU_PERM, EEW_32, 16);
          dst(reader, DST_END, 12, 0, EEW_32);
          src(reader, 0, SRC_STEP, 16, 1, EEW_32);
          src(reader, 2, SRC_FIRST, 5, 0, EEW_32);
          writer = make(FU_ALU, EEW_32, 8);
          dst(writer, DST_STEP, 5, 0, EEW_32);
        end
      endcase
      env.fus[reader.fu].ready_low_until = env.cycle + 1000;
      void'(send(env, reader, "reader held at its port"));
      void'(send(env, writer, names[variant]));
      env.wait_dispatched(writer);
      env.wait_cycles(urange(6, 12));
      env.fus[reader.fu].ready_low_until = env.cycle;
      wait_all(env, '{reader, writer});
      env.wait_idle();
      release_step = variant == 3 ? 0 : reader.take_cycle.size() - 1;
      begin
        int taken = reader.take_cycle[release_step];
        int gap = writer.first_present - taken;
        $display("cycle %0d: %s: reader step taken in %0d, writer step in %0d", env.cycle, names[variant], taken,
                 writer.first_present);
        env.sb.check(gap > 0, $sformatf("%s: writer step in cycle %0d, not after the read in %0d", names[variant],
                                        writer.first_present, taken));
        worst = max2(worst, gap);
      end
    end
    $display("figure: older reader's step taken to the held writer's step: at most %0d cycles (target 3)", worst);
    env.sb.check(worst <= 3, $sformatf("writer step %0d cycles after the read", worst));
  endtask
endclass

// Kills of instructions whose steps and beats wait at slow ports
class issue_fig_kill_test extends issue_random_mix_test;
  `issue_register_test(issue_fig_kill_test, "fig_kill")

  virtual function void configure_more(issue_env env);
    env.knobs.num_instrs = 400;
    env.knobs.flush_pm = 40;
    env.knobs.fu_ready_pct = urange(20, 50);
    env.knobs.opnd_ready_pct = urange(20, 50);
    env.knobs.masked_pct = 40;
    env.knobs.weight_load = 8;
    env.knobs.spread();
  endfunction

  virtual function void final_check(issue_env env);
    $display("figure: kill broadcast in cycle t: %0d steps and %0d beats of killed tags presented in t, %s (target nothing from t + 1)",
             env.refm.killed_presented, env.refm.killed_beats_presented,
             env.refm.late_killed < 0 ? "none later" : $sformatf("the latest %0d cycles after t", env.refm.late_killed));
    env.sb.check(env.refm.late_killed < 0, "a killed tag was presented after the broadcast cycle");
    env.sb.check(env.vcu.kills_sent >= 20, $sformatf("only %0d kills", env.vcu.kills_sent));
  endfunction
endclass
