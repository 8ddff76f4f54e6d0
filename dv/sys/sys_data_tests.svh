// Programs checked on data through the issue block

typedef enum int {
  T_LOAD,
  T_STORE,
  T_ALU,
  T_MAC,
  T_WIDEN,
  T_NARROW,
  T_REDUCE,
  T_GATHER,
  T_SLIDE,
  T_COMPRESS,
  T_COMPARE,
  T_SEGMENT_LOAD,
  T_SEGMENT_STORE,
  T_INDEXED_LOAD,
  T_INDEXED_STORE,
  T_TEMPLATES
} sys_template_e;

class sys_data_test extends avc_sys_test;
  sys_program prog = new();
  sys_gen gen = new();
  sys_bench bench;
  sys_seq_model seq;
  sys_fu units[NUM_FUS];
  mau_env menv;

  // Steps from the bench's stand-in
  bit issue_model;

  // Program shape
  int strips = 40;
  int strip_min = 4;
  int strip_max = 9;
  int weight[T_TEMPLATES];
  int ahead = 4;

  // Unit rates, drawn per unit so that a slow unit leaves older work behind
  int step_ready_pct[NUM_FUS];
  int request_delay_max[NUM_FUS];
  int cpl_delay_max[NUM_FUS];

  // Beat port stability and contents
  int beats_taken;
  int beats_wrong;
  bit beat_waiting;
  mau_operand_t waiting_beat;
  int beat_kill_cycle[NUM_ENTRIES];

  // Expected issue block errors
  logic [ISSUE_ERR_W-1:0] expected_issue_errors = '0;
  logic [ISSUE_ERR_W-1:0] seen_issue_errors = '0;

  // Progress
  int pushed;
  int retired;
  int progress_every = 100;

  virtual function void configure(avc_env env);
    env.knobs.random_traffic = 1'b0;
    env.knobs.chain_pct = 0;
    env.knobs.query_pct = 0;
    env.knobs.vstart_pct = 0;
    env.knobs.resume_wait_pct = 100;
    env.knobs.max_cycles = 200000;
    env.knobs.stall_cycles = 4000;
    env.knobs.progress_every = 0;
    fault_pct = 0;
    misalign_pct = 0;
    foreach (weight[t]) weight[t] = 0;
    for (int u = 0; u < NUM_FUS; u++) begin
      step_ready_pct[u] = chance(30) ? urange(20, 60) : urange(60, 100);
      request_delay_max[u] = urange(0, 6);
      cpl_delay_max[u] = urange(0, 8);
    end
    more(env);
    build();
    $display("program: %0d instructions; units take steps %0d/%0d/%0d/%0d/%0d%% of cycles", gen.ops.size(),
             step_ready_pct[0], step_ready_pct[1], step_ready_pct[2], step_ready_pct[3], step_ready_pct[4]);
  endfunction

  virtual function void configure_mau(mau_env menv);
    super.configure_mau(menv);
    this.menv = menv;
  endfunction

  // Build strips of weighted templates
  virtual function void build();
    for (int s = 0; s < strips; s++) begin
      int length = urange(strip_min, strip_max);
      new_strip();
      for (int k = 0; k < length; k++) emit(pick_template());
    end
  endfunction

  virtual function void new_strip();
    gen.random_strip();
  endfunction

  function sys_template_e pick_template();
    int total = 0;
    int p;
    foreach (weight[t]) total += weight[t];
    p = urange(0, total - 1);
    foreach (weight[t]) begin
      if (p < weight[t]) return sys_template_e'(t);
      p -= weight[t];
    end
    return T_ALU;
  endfunction

  // Emit one template, or a fallback the strip's shape allows
  function void emit(sys_template_e t);
    case (t)
      T_LOAD: void'(gen.any_memory(1'b1));
      T_STORE: void'(gen.any_memory(1'b0));
      T_MAC: void'(gen.arith(chance(50) ? SYS_VMUL : SYS_VMACC, FU_MAC));
      T_WIDEN: if (gen.sew < EEW_64 && gen.lmul <= 2) void'(gen.widen()); else emit(T_ALU);
      T_NARROW: if (gen.sew < EEW_64 && gen.lmul <= 2) void'(gen.narrow()); else emit(T_ALU);
      T_REDUCE: void'(gen.reduce());
      T_GATHER: void'(gen.gather());
      T_SLIDE: void'(gen.slide(chance(50)));
      T_COMPRESS: void'(gen.compress());
      T_COMPARE: void'(gen.compare());
      T_SEGMENT_LOAD, T_SEGMENT_STORE: begin
        int most = 8 / gen.regs_of(gen.lmul);
        if (most < 2) emit(t == T_SEGMENT_LOAD ? T_LOAD : T_STORE);
        else void'(gen.memory(t == T_SEGMENT_LOAD, chance(70) ? MEM_UNIT : MEM_STRIDED, urange(2, min2(most, 8))));
      end
      T_INDEXED_LOAD, T_INDEXED_STORE:
        void'(gen.memory(t == T_INDEXED_LOAD, MEM_INDEXED, 1, eew_e'(urange(0, 3))));
      default: begin
        sys_kind_e kinds[3] = '{SYS_VADD, SYS_VXOR, SYS_VAND};
        void'(gen.arith(kinds[urange(0, 2)], FU_ALU));
      end
    endcase
  endfunction

  // Keep the LSU model silent for memory instructions
  virtual function void drive(avc_env env, ref avc_in_t in);
    avc_instr instr = env.scalar.current;
    if (in.disp_valid && instr != null && instr.is_memory()) instr.xlate_manual = 1'b1;
  endfunction

  // Build the bench models
  virtual function void attach(avc_env env, mau_env menv);
    bench = new(env.sb, prog);
    seq = new(menv.map, env.sb);
    bench.regs.randomize_all();
    seq.regs.copy_from(bench.regs);
    bench.return_latency = menv.mem.return_latency;
    for (int u = 0; u < NUM_FUS; u++) begin
      units[u] = new(op_class_e'(u), env.knobs, bench);
      units[u].ready_pct = step_ready_pct[u];
      units[u].request_delay_max = request_delay_max[u];
      units[u].cpl_delay_max = cpl_delay_max[u];
      env.fu[u] = units[u];
    end
  endfunction

  // MAU instruction with the mask and indices of program order
  function mau_op memory_op(avc_instr instr, sys_vinstr op);
    mau_op m = new();
    sys_regfile rf;
    m.store = op.kind == SYS_STORE;
    m.mode = op.mode;
    m.nf = instr.nf;
    m.eew = instr.eew;
    m.idx_eew = instr.idx_eew;
    m.evl = instr.evl;
    m.vstart = instr.vstart;
    m.masked = op.masked;
    m.base = op.base;
    m.stride = op.stride;
    if (op.masked || op.mode == MEM_INDEXED) rf = seq.speculative();
    if (op.masked) m.mask = rf.regs[0];
    if (op.mode == MEM_INDEXED)
      for (int i = 0; i < instr.evl; i++) m.index[i] = VA_W'(rf.elem(op.vs2, i, op.idx_eew));
    return m;
  endfunction

  virtual task run(avc_env env);
    env.wait_reset_done();
    feed(env, 0, gen.ops.size());
    env.wait_idle();
  endtask

  // Hand ops [from, to) to the scalar core
  task feed(avc_env env, int from, int to);
    for (int i = from; i < to; i++) begin
      while (env.scalar.stream.size() >= ahead) env.wait_cycles(1);
      env.scalar.push(prog.add(gen.ops[i]));
      pushed++;
    end
  endtask

  // Fetch the instructions that a reset lost again, ahead of the ones not yet dispatched, as a
  // restart from the oldest unretired instruction would. An indexed access then still finds the
  // index that its vand wrote.
  function void refetch_lost(avc_env env);
    avc_instr order[$];
    foreach (seq.inflight[i]) order.push_back(seq.inflight[i].instr.clone());
    if (env.scalar.current != null) order.push_back(env.scalar.current);
    env.scalar.current = null;
    foreach (env.scalar.stream[i]) order.push_back(env.scalar.stream[i]);
    env.scalar.stream.delete();
    foreach (order[i]) env.scalar.push(order[i]);
    if (seq.inflight.size() > 0)
      $display("cycle %0d: %0d instructions lost in the reset are fetched again", env.cycle, seq.inflight.size());
  endfunction

  // Restore the program's vl in refetched copies after a trim. The scalar core model trims the
  // vl of the instructions that a trim kills, as a later vsetvl would, but here an index or
  // gather vector must keep covering the elements of the instruction that reads it.
  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    if (out.kill_valid === 1'b1 && in.rst_n === 1'b1)
      for (int t = 0; t < NUM_ENTRIES; t++) if (out.kill_mask[t]) beat_kill_cycle[t] = env.cycle;
    if (out.ans_event_valid === 1'b1 && out.ans_event.kind == ANS_TRAP
        && out.ans_event.cause inside {CAUSE_LOAD_MISALIGNED, CAUSE_STORE_MISALIGNED})
      env.sb.fail($sformatf("misaligned trap at element %0d tval %h of tag %0d, but the program aligns every element",
                            out.ans_event.vstart, out.ans_event.tval, out.ans_event.tag));
    if (out.ans_event_valid === 1'b1 && out.ans_event.kind == ANS_TRIM)
      foreach (env.scalar.stream[i]) begin
        sys_vinstr op = prog.find(env.scalar.stream[i]);
        if (op != null && env.scalar.stream[i].vl != op.vl && op.mode != MEM_WHOLE) begin
          env.scalar.stream[i].vl = op.vl;
          env.scalar.stream[i].update();
        end
      end
    if (out.ret_valid === 1'b1 && in.rst_n === 1'b1) begin
      retired++;
      if (retired % progress_every == 0)
        $display("cycle %0d: %0d of %0d instructions handed over, %0d retired, %0d executed by the sequential model",
                 env.cycle, pushed, gen.ops.size(), retired, seq.executed);
    end
  endfunction

  // Trace line for +SYS_TRACE
  function void trace(avc_env env, avc_in_t vin, avc_out_t vout, mau_in_t min, mau_out_t mout, issue_out_t iout,
                      logic [NUM_FUS-1:0] ready, avc_instr accepted);
    string line = "";
    if (vin.rst_n !== 1'b1) begin
      $display("%0d: reset", env.cycle);
      return;
    end
    if (accepted != null) line = {line, $sformatf(" disp tag %0d stag %0d %s", vout.disp_tag, accepted.stag,
                                                  prog.find(accepted).name())};
    for (int u = 0; u < NUM_FUS; u++) begin
      if (iout.step_valid[u])
        line = {line, $sformatf(" step%0d #%0d tag %0d (%0d,%0d) [%0d,%0d] l%b d%0d s%0d/%0d/%0d%s%s%s", u,
                                bench.owner[iout.step[u].tag] != null ? bench.owner[iout.step[u].tag].op.id : -1,
                                iout.step[u].tag,
                                iout.step[u].group, iout.step[u].field, iout.step[u].elem_lo, iout.step[u].elem_hi,
                                iout.step[u].lanes, iout.step[u].dst_reg, iout.step[u].src_reg[0],
                                iout.step[u].src_reg[1], iout.step[u].src_reg[2], iout.step[u].first ? " first" : "",
                                iout.step[u].last ? " last" : "", ready[u] ? "+" : "-")};
      if (vin.wr_req_valid[u])
        line = {line, $sformatf(" req%0d tag %0d g%0d.%0d%s", u, vin.wr_req[u].tag, vin.wr_req[u].group,
                                vin.wr_req[u].field, vout.wr_grant[u] ? $sformatf("+<%0d", vout.wr_elem_limit[u]) : "-")};
      if (vin.cpl_valid[u])
        line = {line, $sformatf(" cpl%0d tag %0d g%0d.%0d", u, vin.cpl[u].tag, vin.cpl[u].group, vin.cpl[u].field)};
    end
    if (iout.rf_read_valid) line = {line, $sformatf(" read v%0d", iout.rf_read_reg)};
    if (iout.opnd_valid) line = {line, $sformatf(" beat tag %0d%s", iout.opnd.tag, mout.opnd_ready ? "+" : "-")};
    if (min.instr_valid) line = {line, $sformatf(" mau tag %0d%s", min.instr.tag, mout.instr_ready ? "+" : "-")};
    if (mout.mem_valid)
      line = {line, $sformatf(" mem%s tag %0d e%0d %h%s", mout.mem.store ? "st" : "ld", mout.mem.tag, mout.mem.elem,
                              mout.mem.bytes, min.mem_ready ? "+" : "-")};
    for (int p = 0; p < XLATE_PORTS; p++)
      if (mout.xlate_valid[p])
        line = {line, $sformatf(" xl tag %0d%s[%0d:%0d]", mout.xlate[p].tag, mout.xlate[p].fault ? "!" : "",
                                mout.xlate[p].lo, mout.xlate[p].hi)};
    if (vout.kill_valid) line = {line, $sformatf(" kill %b", vout.kill_mask)};
    if (vout.ans_event_valid)
      line = {line, $sformatf(" %s tag %0d at %0d", vout.ans_event.kind.name(), vout.ans_event.tag,
                              vout.ans_event.kind == ANS_TRIM ? int'(vout.ans_event.vl) : int'(vout.ans_event.vstart))};
    if (vout.irq_accept_valid)
      line = {line, $sformatf(" irq tag %0d at %0d%s%s", vout.irq_accept.tag, vout.irq_accept.vstart,
                              vout.irq_accept.after ? " after" : "", vout.irq_accept.idle ? " idle" : "")};
    if (vout.rel_valid) line = {line, $sformatf(" rel tag %0d <%0d", vout.rel.tag, vout.rel.limit)};
    if (vout.ret_valid)
      line = {line, $sformatf(" ret tag %0d stag %0d %s", vout.ret.tag, vout.ret.stag, vout.ret.outcome.name())};
    if (vin.flush_valid) line = {line, $sformatf(" flush %0d", vin.flush_stag)};
    if (line != "") $display("%0d:%s", env.cycle, line);
  endfunction

  // The MAU bench queues the beats that each instruction owes, with the mask and index of program
  // order, and takes the one in front when the address unit takes the issue block's beat
  function void check_beat(avc_env env, mau_vcu_follower follower, issue_out_t iout, mau_out_t mout);
    mau_op owner;
    if (iout.opnd_valid !== 1'b1 || mout.opnd_ready !== 1'b1) return;
    beats_taken++;
    if (follower.beat_op.size() == 0) begin
      env.sb.fail($sformatf("issue block beat for tag %0d taken, but no instruction owes one", iout.opnd.tag));
      return;
    end
    owner = follower.beat_op[0];
    if (owner.tag != iout.opnd.tag) begin
      env.sb.fail($sformatf("issue block beat for tag %0d taken, but the next beat owed is of %s", iout.opnd.tag,
                            owner.name()));
    end else if (!owner.killed) begin
      logic [VLEN-1:0] used = beat_bits(owner, owner.beats_taken);
      if (((iout.opnd.data ^ follower.beat_data[0]) & used) != '0) begin
        beats_wrong++;
        env.sb.fail($sformatf("issue block beat %0d of %s carries %h, program order gives %h in bits %h",
                              owner.beats_taken, owner.name(), iout.opnd.data, follower.beat_data[0], used));
      end
    end
  endfunction

  // Bits of beat k that the address unit uses: the mask of [vstart, evl), or the indices of that
  // range in one index group
  function logic [VLEN-1:0] beat_bits(mau_op op, int k);
    logic [VLEN-1:0] used = '0;
    int per = op.index_per_beat();
    int width = VLEN / per;
    int g;
    if (op.masked && k == 0) begin
      for (int i = op.vstart; i < op.evl; i++) used[i] = 1'b1;
      return used;
    end
    g = op.first_index_beat() + k - int'(op.masked);
    for (int i = max2(op.vstart, g * per); i < min2(op.evl, (g + 1) * per); i++)
      for (int b = 0; b < width; b++) used[(i % per) * width + b] = 1'b1;
    return used;
  endfunction

  // Check the issue block's outputs
  virtual function void system_cycle(avc_env env, mau_in_t min, mau_out_t mout, issue_out_t iout, logic rst_n);
    if (rst_n !== 1'b1) begin
      if (iout.step_valid !== '0 || iout.rf_read_valid !== 1'b0 || iout.opnd_valid !== 1'b0)
        env.sb.fail($sformatf("issue block output valid in a reset cycle: steps %b read %b beat %b", iout.step_valid,
                              iout.rf_read_valid, iout.opnd_valid));
      seen_issue_errors = '0;
      beat_waiting = 1'b0;
      return;
    end

    // Check that a waiting beat stays presented. The environment has counted this cycle
    // already, so the last one is env.cycle - 2.
    if (beat_waiting && (iout.opnd_valid !== 1'b1 || iout.opnd !== waiting_beat)
        && beat_kill_cycle[waiting_beat.tag] != env.cycle - 2)
      env.sb.fail($sformatf("issue block beat for tag %0d withdrawn or changed before the address unit took it",
                            waiting_beat.tag));
    beat_waiting = iout.opnd_valid === 1'b1 && mout.opnd_ready !== 1'b1;
    waiting_beat = iout.opnd;
    if ($isunknown({iout.step_valid, iout.rf_read_valid, iout.opnd_valid, iout.err_status}))
      env.sb.fail($sformatf("issue block valid or error output unknown: steps %b read %b beat %b errors %b",
                            iout.step_valid, iout.rf_read_valid, iout.opnd_valid, iout.err_status));
    else if (iout.err_status != seen_issue_errors) begin
      if ((iout.err_status & ~expected_issue_errors) != '0)
        env.sb.fail($sformatf("issue block error status %b, none expected beyond %b", iout.err_status,
                              expected_issue_errors));
      seen_issue_errors = iout.err_status;
    end
  endfunction

  // Compare the final state
  function void compare(avc_env env);
    int bad_regs = 0;
    int bad_bytes = 0;
    int bytes = 0;
    if (seq.inflight.size() != 0)
      env.sb.fail($sformatf("sequential model: %0d instructions never retired, first %s", seq.inflight.size(),
                            seq.inflight[0].op.name()));
    foreach (seq.regs.regs[r]) begin
      if (seq.regs.regs[r] === bench.regs.regs[r]) continue;
      bad_regs++;
      if (bad_regs <= 6) begin
        string diff = "";
        for (int w = 0; w < VLEN / 32; w++)
          if (seq.regs.regs[r][w*32+:32] !== bench.regs.regs[r][w*32+:32])
            diff = {diff, $sformatf(" bits %0d:%0d %h, expected %h;", w * 32 + 31, w * 32, bench.regs.regs[r][w*32+:32],
                                    seq.regs.regs[r][w*32+:32])};
        env.sb.fail($sformatf("final v%0d differs from the sequential model:%s last written by %s", r, diff,
                              seq.last_writer[r]));
      end
    end
    foreach (seq.mem.bytes[a]) begin
      bytes++;
      if (bench.mem.read(a) !== seq.mem.bytes[a]) begin
        bad_bytes++;
        if (bad_bytes <= 6)
          env.sb.fail($sformatf("memory byte at physical %h is %h, the sequential model has %h", a, bench.mem.read(a),
                                seq.mem.bytes[a]));
      end
    end
    foreach (bench.mem.bytes[a])
      if (!seq.mem.bytes.exists(a)) begin
        bytes++;
        if (bench.mem.bytes[a] !== sys_memory::pattern(a)) begin
          bad_bytes++;
          if (bad_bytes <= 6)
            env.sb.fail($sformatf("memory byte at physical %h is %h, which no retired store wrote", a,
                                  bench.mem.bytes[a]));
        end
      end
    $display("system: final state: %0d registers and %0d memory bytes compared, %0d registers and %0d bytes differ",
             SYS_REGS, bytes, bad_regs, bad_bytes);
    if (bad_regs > 6 || bad_bytes > 6)
      env.sb.fail($sformatf("%0d registers and %0d memory bytes differ in all", bad_regs, bad_bytes));
  endfunction

  virtual function void report(avc_env env, mau_env menv, sys_load_return loads);
    int taken = 0;
    int dropped = 0;
    int poisoned = 0;
    foreach (units[u]) begin
      taken += units[u].steps_taken;
      dropped += units[u].steps_dropped;
      poisoned += units[u].poisoned_lanes;
    end
    $display("system: %0d instructions executed by the sequential model, %0d stopped (%0d at a vstart inside a group), %0d resyncs, %0d pages mapped after traps",
             seq.executed, seq.stopped, seq.stopped_inside_group, seq.resyncs, seq.pages_mapped);
    $display("system: steps taken %0d, dropped %0d; steps by unit %0d/%0d/%0d/%0d/%0d; register reads for beats %0d",
             taken, dropped, units[0].steps_taken, units[1].steps_taken, units[2].steps_taken, units[3].steps_taken,
             units[4].steps_taken, bench.reads);
    $display("system: load bytes %0d, store bytes %0d, store accesses held for data %0d cycles",
             bench.load_bytes, bench.store_bytes, bench.store_waits);
    $display("system: steps that leave out a lane %0d, load elements written without data %0d, store bytes without data %0d, unit writes unlike the sequential model %0d",
             poisoned, bench.missing_load_data, bench.missing_store_data, seq.unit_errors);
    $display("system: operand beats taken %0d, unlike program order %0d", beats_taken, beats_wrong);
    compare(env);
    extra_report(env, menv);
  endfunction

  virtual function void extra_report(avc_env env, mau_env menv);
  endfunction
endclass

// Dependent chains across all five units
class sys_chain_test extends sys_data_test;
  `avc_register_test(sys_chain_test, "sys_chain")

  virtual function void more(avc_env env);
    weight[T_LOAD] = 4;
    weight[T_STORE] = 3;
    weight[T_ALU] = 4;
    weight[T_MAC] = 4;
    weight[T_SLIDE] = 2;
    weight[T_GATHER] = 1;
    weight[T_REDUCE] = 1;
    weight[T_COMPARE] = 1;
    gen.recent_pct = 85;
  endfunction
endclass

// The same program through the bench's in-order stand-in for the issue block
class sys_chain_model_test extends sys_chain_test;
  `avc_register_test(sys_chain_model_test, "sys_chain_model")

  virtual function void more(avc_env env);
    super.more(env);
    issue_model = 1'b1;
  endfunction
endclass

class sys_widen_narrow_test extends sys_data_test;
  `avc_register_test(sys_widen_narrow_test, "sys_widen_narrow")

  virtual function void more(avc_env env);
    weight[T_WIDEN] = 5;
    weight[T_NARROW] = 5;
    weight[T_ALU] = 2;
    weight[T_LOAD] = 1;
    weight[T_STORE] = 1;
  endfunction

  virtual function void new_strip();
    gen.random_strip(2);
  endfunction
endclass

class sys_reduce_test extends sys_data_test;
  `avc_register_test(sys_reduce_test, "sys_reduce")

  virtual function void more(avc_env env);
    weight[T_REDUCE] = 6;
    weight[T_ALU] = 3;
    weight[T_MAC] = 2;
    weight[T_COMPARE] = 1;
    weight[T_LOAD] = 1;
    weight[T_STORE] = 1;
  endfunction
endclass

class sys_gather_test extends sys_data_test;
  `avc_register_test(sys_gather_test, "sys_gather")

  virtual function void more(avc_env env);
    weight[T_GATHER] = 6;
    weight[T_ALU] = 2;
    weight[T_MAC] = 1;
    weight[T_LOAD] = 1;
    weight[T_STORE] = 1;
  endfunction
endclass

class sys_slide_test extends sys_data_test;
  `avc_register_test(sys_slide_test, "sys_slide")

  virtual function void more(avc_env env);
    weight[T_SLIDE] = 6;
    weight[T_ALU] = 2;
    weight[T_MAC] = 1;
    weight[T_LOAD] = 1;
    weight[T_STORE] = 1;
  endfunction
endclass

class sys_compress_test extends sys_data_test;
  `avc_register_test(sys_compress_test, "sys_compress")

  virtual function void more(avc_env env);
    weight[T_COMPRESS] = 5;
    weight[T_COMPARE] = 2;
    weight[T_ALU] = 2;
    weight[T_LOAD] = 1;
    weight[T_STORE] = 1;
  endfunction
endclass

// Compares at short vl with masked readers
class sys_compare_short_test extends sys_data_test;
  `avc_register_test(sys_compare_short_test, "sys_compare_short")

  virtual function void more(avc_env env);
    weight[T_COMPARE] = 6;
    weight[T_ALU] = 3;
    weight[T_MAC] = 1;
    weight[T_LOAD] = 2;
    weight[T_STORE] = 2;
    gen.short_vl_pct = 80;
    gen.masked_pct = 50;
  endfunction
endclass

class sys_segment_test extends sys_data_test;
  `avc_register_test(sys_segment_test, "sys_segment")

  virtual function void more(avc_env env);
    weight[T_SEGMENT_LOAD] = 5;
    weight[T_SEGMENT_STORE] = 4;
    weight[T_ALU] = 3;
    weight[T_MAC] = 1;
    weight[T_COMPARE] = 1;
  endfunction

  virtual function void new_strip();
    gen.random_strip(2);
  endfunction
endclass

// Indexed accesses behind a vand
class sys_indexed_test extends sys_data_test;
  `avc_register_test(sys_indexed_test, "sys_indexed")

  virtual function void more(avc_env env);
    weight[T_INDEXED_LOAD] = 5;
    weight[T_INDEXED_STORE] = 4;
    weight[T_ALU] = 2;
    weight[T_LOAD] = 1;
    weight[T_STORE] = 1;
    weight[T_COMPARE] = 1;
  endfunction
endclass

// Traps, trims, interrupts and flushes in mid-chain
class sys_stops_test extends sys_data_test;
  `avc_register_test(sys_stops_test, "sys_stops")

  virtual function void more(avc_env env);
    weight[T_LOAD] = 5;
    weight[T_STORE] = 4;
    weight[T_ALU] = 3;
    weight[T_MAC] = 3;
    weight[T_SLIDE] = 1;
    weight[T_INDEXED_LOAD] = 1;
    weight[T_SEGMENT_LOAD] = 1;
    weight[T_COMPARE] = 1;
    gen.fof_weight = 8;
    gen.cross_pct = 40;
    gen.trim_page = 1'b1;
    gen.trim_pct = 60;
    gen.region_pages = 8;
    env.knobs.irq_pct = 2;
    env.knobs.irq_busy_pct = 60;
    env.knobs.flush_pct = 2;
    env.knobs.flush_taken_pct = 40;
    strips = 60;
  endfunction

  // Fault some region pages and the trim page
  virtual function void attach(avc_env env, mau_env menv);
    super.attach(env, menv);
    for (int p = 0; p < gen.region_pages; p++)
      if (chance(40)) menv.map.set((gen.region >> PAGE_W) + VPN_W'(p), 1'b1, chance(30));
    menv.map.set((gen.region >> PAGE_W) + VPN_W'(gen.region_pages), 1'b1);
    seq.keep_faulting[(gen.region >> PAGE_W) + VPN_W'(gen.region_pages)] = 1'b1;
  endfunction

  // Fault pages again after traps map them, so that a resumed copy can fault again at its
  // vstart. A page changes only while no instruction in flight touches it, because the MAU's model
  // takes faults from the page map at dispatch.
  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    bit busy[logic [VPN_W-1:0]];
    super.observe(env, in, out);
    if (out.ret_valid !== 1'b1 || !chance(20)) return;
    foreach (bench.live_entries[i])
      if (bench.live_entries[i].mop != null) foreach (bench.live_entries[i].mop.pages[vpn]) busy[vpn] = 1'b1;
    foreach (menv.tlb.owed[i]) busy[menv.tlb.owed[i].vpn] = 1'b1;
    for (int p = 0; p < gen.region_pages; p++) begin
      logic [VPN_W-1:0] vpn = (gen.region >> PAGE_W) + VPN_W'(p);
      if (!busy.exists(vpn) && chance(15)) menv.map.set(vpn, 1'b1, chance(30));
    end
  endfunction

  virtual function void extra_report(avc_env env, mau_env menv);
    string missing = "";
    if (menv.vcu.traps == 0) missing = {missing, " trap"};
    if (menv.vcu.trims == 0) missing = {missing, " trim"};
    if (menv.vcu.interrupts == 0) missing = {missing, " interrupt stop"};
    if (env.scalar.flushes == 0) missing = {missing, " flush"};
    $display("system: %0d traps, %0d trims and %0d interrupt stops of memory instructions, %0d flushes",
             menv.vcu.traps, menv.vcu.trims, menv.vcu.interrupts, env.scalar.flushes);
    env.sb.check(missing == "", {"the run saw no", missing});
  endfunction
endclass

// Resets in mid-traffic; the sequential model takes the bench's state at each one
class sys_reset_traffic_test extends sys_data_test;
  `avc_register_test(sys_reset_traffic_test, "sys_reset_traffic")

  int resets_wanted;

  virtual function void more(avc_env env);
    weight[T_LOAD] = 4;
    weight[T_STORE] = 3;
    weight[T_ALU] = 3;
    weight[T_MAC] = 2;
    weight[T_INDEXED_LOAD] = 1;
    weight[T_COMPARE] = 1;
    weight[T_SLIDE] = 1;
    env.knobs.dispatch_after_reset = 1'b1;
    strips = 60;
    resets_wanted = urange(3, 5);
  endfunction

  virtual task run(avc_env env);
    int chunk;
    env.wait_reset_done();
    chunk = gen.ops.size() / (resets_wanted + 1);
    for (int r = 0; r <= resets_wanted; r++) begin
      feed(env, r * chunk, r == resets_wanted ? gen.ops.size() : (r + 1) * chunk);
      if (r == resets_wanted) break;
      while (env.model.size() < 4 && env.scalar.stream.size() > 0) env.wait_cycles(1);
      env.wait_cycles(urange(0, 6));
      $display("cycle %0d: reset with %0d VCU entries in flight", env.cycle, env.model.size());
      env.assert_reset(urange(1, 5));
      env.wait_cycles(1);
      while (env.reset_left > 0) env.wait_cycles(1);
    end
    env.wait_idle();
  endtask
endclass
