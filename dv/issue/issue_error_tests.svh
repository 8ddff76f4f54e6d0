// Protocol error tests

// Light random traffic with one kind of bad input now and then; every other check stays on
class issue_error_test extends issue_test;
  int injections;
  int wanted = 6;
  bit armed;

  virtual function void configure(issue_env env);
    env.knobs.num_instrs = 300;
    env.knobs.phantom_pct = 40;
    setup(env);
  endfunction

  virtual function void setup(issue_env env);
  endfunction

  virtual task run(issue_env env);
    $assertoff(0, tb_issue.dut);
    while (injections < wanted) begin
      env.wait_cycles(urange(20, 120));
      armed = 1'b1;
      while (armed) begin
        if (!env.source_left()) env.knobs.num_instrs += 20;
        env.wait_cycles(1);
      end
    end
    env.wait_idle();
    $asserton(0, tb_issue.dut);
  endtask

  virtual function void final_check(issue_env env);
    $display("%0d bad inputs sent", injections);
    env.sb.check(injections >= wanted, $sformatf("only %0d of %0d bad inputs sent", injections, wanted));
  endfunction

  function int free_port(issue_in_t in);
    for (int f = 0; f < NUM_FUS; f++) if (!in.cpl_valid[f]) return f;
    return -1;
  endfunction

  function void sent(issue_env env, string what);
    injections++;
    armed = 1'b0;
    $display("cycle %0d: bad input %0d: %s", env.cycle, injections, what);
  endfunction
endclass

// Completion reports for a tag with no instruction, outside and inside drain windows
class issue_err_cpl_free_test extends issue_error_test;
  `issue_register_test(issue_err_cpl_free_test, "err_cpl_free")

  virtual function void setup(issue_env env);
    env.knobs.flush_pm = 4;
  endfunction

  virtual function void drive(issue_env env, ref issue_in_t in);
    int port = free_port(in);
    int t = env.cycle;
    if (!armed || port < 0 || in.kill_valid || env.refm.drain_open(t)) return;
    for (int tag = 0; tag < NUM_ENTRIES; tag++) begin
      bit busy = env.vcu.tag_busy(tag) || (in.disp_valid && int'(in.disp.tag) == tag)
          || (in.ret_valid && int'(in.ret.tag) == tag);
      foreach (env.refm.instrs[i])
        if (int'(env.refm.instrs[i].tag) == tag && !env.refm.instrs[i].dead(t)) busy = 1'b1;
      if (busy) continue;
      in.cpl_valid[port] = 1'b1;
      in.cpl[port] = random_complete_t();
      in.cpl[port].tag = vcu_tag_t'(tag);
      sent(env, $sformatf("FU %0d reports tag %0d, which has no instruction", port, tag));
      return;
    end
  endfunction
endclass

// Repeated reports, reports of a group with no destination register and one register from two FUs
class issue_err_cpl_reg_test extends issue_error_test;
  `issue_register_test(issue_err_cpl_reg_test, "err_cpl_reg")

  virtual function void setup(issue_env env);
    env.knobs.latency_max = 12;
    env.knobs.spread();
  endfunction

  virtual function void drive(issue_env env, ref issue_in_t in);
    int port = free_port(in);
    int t = env.cycle;
    int variant = injections % 3;
    if (!armed || port < 0 || in.kill_valid || in.ret_valid) return;

    // The same register from two FUs in one cycle
    if (variant == 2) begin
      for (int f = 0; f < NUM_FUS; f++)
        if (in.cpl_valid[f] && env.writes[f].valid && !env.writes[f].phantom
            && env.writes[f].instr.dst.kind == DST_STEP && !env.writes[f].instr.dead(t)) begin
          in.cpl_valid[port] = 1'b1;
          in.cpl[port] = in.cpl[f];
          sent(env, $sformatf("FUs %0d and %0d report (%0d,%0d) of %s", f, port, in.cpl[f].group, in.cpl[f].field,
                              env.writes[f].instr.name()));
          return;
        end
      return;
    end

    foreach (env.refm.instrs[i]) begin
      issue_instr instr = env.refm.instrs[i];
      if (!instr.joined || instr.dead(t) || instr.retire_cycle < NEVER || instr.vcu_kill_cycle < NEVER) continue;

      // A report repeated after the first one removed its register
      if (variant == 0 && instr.dst.kind == DST_STEP)
        foreach (instr.reported[k])
          if (instr.reported[k] && instr.report_cycle[k] < t) begin
            in.cpl_valid[port] = 1'b1;
            in.cpl[port] = random_complete_t();
            in.cpl[port].tag = instr.tag;
            in.cpl[port].group = GROUP_W'(instr.steps[k].group);
            in.cpl[port].field = FIELD_W'(instr.steps[k].field);
            sent(env, $sformatf("FU %0d repeats the report of (%0d,%0d) of %s", port, instr.steps[k].group,
                                instr.steps[k].field, instr.name()));
            return;
          end

      // A group other than 0 of a destination written at the end
      if (variant == 1 && instr.end_dst()) begin
        in.cpl_valid[port] = 1'b1;
        in.cpl[port] = random_complete_t();
        in.cpl[port].tag = instr.tag;
        in.cpl[port].group = GROUP_W'(urange(1, MAX_GROUPS - 1));
        in.cpl[port].field = '0;
        sent(env, $sformatf("FU %0d reports group %0d of %s", port, in.cpl[port].group, instr.name()));
        return;
      end
    end
  endfunction
endclass

// Misaligned and overflowing register groups, and shapes that do not fit eight registers
class issue_err_shape_test extends issue_error_test;
  `issue_register_test(issue_err_shape_test, "err_shape")

  virtual function void setup(issue_env env);
    wanted = 8;
  endfunction

  virtual function void drive(issue_env env, ref issue_in_t in);
    issue_instr instr;
    if (!armed) return;
    instr = bad_shape(env, injections % 4);
    if (instr == null) return;
    env.vcu.queue.push_front(instr);
    env.vcu.all.push_back(instr);
    sent(env, $sformatf("%s: %s", instr.name(), instr.shape_text()));
  endfunction

  // One shape of a class that breaks a register rule
  function issue_instr bad_shape(issue_env env, int variant);
    for (int tries = 0; tries < 200; tries++) begin
      issue_instr instr = env.source.make_kind(variant == 3 ? KIND_LOAD : chance(50) ? KIND_ARITH : KIND_STORE);
      if (instr == null) continue;
      case (variant)
        // Base off its group alignment
        0: begin
          if (instr.shape_count() == 0) continue;
          if (instr.dst.kind == DST_STEP) instr.dst.base = vreg_t'(instr.dst.base + 1);
          else foreach (instr.src[s]) if (instr.src[s].kind == SRC_STEP) instr.src[s].base = vreg_t'(instr.src[s].base + 1);
          instr.note = "misaligned";
        end
        // Group that runs past v31
        1: begin
          int regs = 1 << instr.shape_count();
          if (regs == 1) continue;
          if (instr.dst.kind == DST_STEP) instr.dst.base = vreg_t'(NUM_REGS - regs / 2);
          else foreach (instr.src[s]) if (instr.src[s].kind == SRC_STEP) instr.src[s].base = vreg_t'(NUM_REGS - regs / 2);
          instr.note = "past v31";
        end
        // Aligned segment that runs past v31
        2: begin
          if (instr.nf < 2 || instr.shape_count() > 1) continue;
          if (instr.dst.kind == DST_STEP) instr.dst.base = vreg_t'(NUM_REGS - (1 << instr.shape_count()));
          else foreach (instr.src[s]) if (instr.src[s].kind == SRC_STEP) instr.src[s].base = vreg_t'(NUM_REGS - (1 << instr.shape_count()));
          instr.note = "segment past v31";
        end
        // More than eight groups at EEW 64 over eight registers
        default: begin
          instr.fu = FU_LOAD;
          instr.kind = KIND_DIRECTED;
          instr.eew = EEW_64;
          instr.nf = 1;
          instr.masked = 1'b0;
          foreach (instr.src[s]) instr.src[s].kind = SRC_NONE;
          instr.dst = '{kind: DST_STEP, base: vreg_t'(8), count: COUNT_W'(3), eew: EEW_64};
          instr.evl = urange(36, 64);
          instr.vstart = 0;
          instr.note = "more than eight groups";
        end
      endcase
      instr.masked = instr.masked && !instr.memory();
      instr.build();
      if (instr.well_formed || instr.steps.size() == 0) continue;
      return instr;
    end
    return null;
  endfunction
endclass

// A dispatch into a tag in use with no retire record for the old instruction
class issue_err_replace_test extends issue_error_test;
  `issue_register_test(issue_err_replace_test, "err_replace")

  virtual function void setup(issue_env env);
    env.knobs.retire_pct = 20;
    env.knobs.dispatch_gap_pct = 10;
  endfunction

  virtual function void drive(issue_env env, ref issue_in_t in);
    if (armed && !env.vcu.replace_armed && env.vcu.replace_victim == null) env.vcu.replace_armed = 1'b1;
  endfunction

  virtual function void observe(issue_env env, issue_in_t in, issue_out_t out);
    if (env.vcu.replace_victim != null) begin
      sent(env, $sformatf("%s dispatched over %s", env.vcu.entries[$].name(), env.vcu.replace_victim.name()));
      env.vcu.replace_victim = null;
    end
  endfunction
endclass

// More instructions with reads owed than the job queue holds, while the MAU takes no beat
class issue_err_job_overflow_test extends issue_directed_test;
  `issue_register_test(issue_err_job_overflow_test, "err_job_overflow")

  virtual function void setup(issue_env env);
    env.fast_ports();
  endfunction

  virtual task run(issue_env env);
    issue_instr loads[$];
    $assertoff(0, tb_issue.dut);
    env.mau.hold_low = 1'b1;
    for (int i = 0; i < JOB_DEPTH + 6; i++) begin
      issue_instr load = make(FU_LOAD, EEW_32, 8, 0, 1, 1'b1);
      dst(load, DST_STEP, 8 + (i % 4), 0, EEW_32);
      loads.push_back(send(env, load, "mask beat owed"));
    end
    foreach (loads[i]) env.wait_dispatched(loads[i]);
    env.wait_cycles(20);
    $display("cycle %0d: %0d loads dispatched with the operand port held, error status %b", env.cycle, loads.size(),
             env.seen_errors);
    env.mau.hold_low = 1'b0;
    wait_all(env, loads);
    env.wait_idle();
    $asserton(0, tb_issue.dut);
  endtask

  virtual function void final_check(issue_env env);
    int overflowed = 0;
    foreach (env.vcu.all[i]) overflowed += int'(env.vcu.all[i].overflow);
    $display("loads whose reads were not made: %0d", overflowed);
    env.sb.check(env.refm.expected_errors[IERR_JOB_OVERFLOW], "the job queue never overflowed");
  endfunction
endclass
