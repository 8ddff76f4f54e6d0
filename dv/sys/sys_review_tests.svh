// Directed programs for the issue block

// Fixed instruction list with random data and timing
class sys_directed_test extends sys_data_test;
  virtual function void build();
  endfunction

  // Segment access at a chosen group
  function sys_vinstr segment(bit load, mem_mode_e mode, int nf, int vd, logic [VA_W-1:0] base, bit masked = 1'b0);
    sys_vinstr op = gen.memory(load, mode, nf);
    op.vd = vd;
    op.masked = masked;
    if (mode == MEM_UNIT) op.base = base;
    return op;
  endfunction

  // Element-wise instruction on chosen registers
  function sys_vinstr on_regs(sys_kind_e kind, op_class_e unit, int vd, int vs2, int vs1 = -1,
                              logic [63:0] imm = '0);
    sys_vinstr op = gen.arith(kind, unit);
    op.vd = vd;
    op.vs2 = vs2;
    op.vs1 = kind inside {SYS_VXOR, SYS_VAND} ? -1 : vs1;
    op.imm = imm;
    op.masked = 1'b0;
    return op;
  endfunction

  // Save a register to its own memory slot
  function void save(int r, int slot);
    sys_vinstr op = gen.memory(1'b0, MEM_WHOLE);
    op.whole_regs = 1;
    op.lmul = 0;
    op.vd = r;
    op.base = gen.region + VA_W'(8192 + slot * 32);
  endfunction
endclass

// I1: segment loads and stores with nf = 3, 5 and 7 and with fractional EMUL, each field read by
// a dependent instruction, rewritten in place, stored as segments and loaded back
class sys_review_i1_test extends sys_directed_test;
  `avc_register_test(sys_review_i1_test, "sys_review_i1")

  // nf, SEW and log2 EMUL; the first two are the review's cases
  int shapes[$][3] = '{'{3, 0, 0}, '{4, 0, -1}, '{3, 1, 1}, '{5, 0, -1}, '{5, 2, -2}, '{7, 1, -1}, '{7, 0, -3},
                      '{3, 2, -1}, '{6, 3, 0}, '{8, 0, -2}, '{2, 0, 2}, '{5, 3, 0}, '{7, 2, 0}};

  virtual function void more(avc_env env);
    gen.region_pages = 4;
    gen.masked_pct = 0;
  endfunction

  virtual function void build();
    int slot = 0;
    for (int round = 0; round < 2; round++)
      foreach (shapes[k]) begin
        int nf = shapes[k][0];
        eew_e sew = eew_e'(shapes[k][1]);
        int lmul = shapes[k][2];
        int regs = 1 << max2(0, lmul);
        int vd = chance(50) ? 8 : 16;
        int copy = 24 - vd;
        int extra = 4;
        logic [VA_W-1:0] from = gen.region + VA_W'(urange(0, 200) * 8);
        logic [VA_W-1:0] to = gen.region + VA_W'(4096 + urange(0, 200) * 8);
        gen.strip(sew, lmul, round == 0 ? vlmax_at(sew, lmul) : urange(1, vlmax_at(sew, lmul)));

        // Load, then read every field
        void'(segment(1'b1, chance(70) ? MEM_UNIT : MEM_STRIDED, nf, vd, from));
        for (int f = 0; f < nf; f++) begin
          int reader = 24 + (f * regs) % 8;
          void'(on_regs(SYS_VADD, f % 2 ? FU_MAC : FU_ALU, reader, vd + f * regs, extra));
          save(reader, slot++);
        end

        // Rewrite, store and load back
        for (int f = 0; f < nf; f++)
          void'(on_regs(f % 2 ? SYS_VXOR : SYS_VADD, FU_ALU, vd + f * regs, vd + f * regs, extra,
                        64'h5a5a_5a5a_5a5a_5a5a));
        void'(segment(1'b0, MEM_UNIT, nf, vd, to));
        void'(segment(1'b1, MEM_UNIT, nf, copy, to));
        for (int f = 0; f < nf; f++)
          void'(on_regs(SYS_VMUL, FU_MAC, 24 + (f * regs) % 8, copy + f * regs, vd + f * regs));
      end
  endfunction
endclass

// I2: narrowing, widening, gather, slide, compress and compare at short vl, where the sources or
// the result bits lie in lanes that the destination's elements do not reach
class sys_review_i2_test extends sys_directed_test;
  `avc_register_test(sys_review_i2_test, "sys_review_i2")

  int slot;

  virtual function void more(avc_env env);
    gen.masked_pct = 0;
    gen.region_pages = 4;
  endfunction

  function void case_narrow(eew_e sew, int vl);
    sys_vinstr op;
    gen.strip(sew, 0, vl);
    op = gen.narrow();
    op.vd = 1;
    op.vs2 = 2;
    op.imm = chance(50) ? '0 : 64'(urange(1, eew_bits(sew)));
    save(1, slot++);
  endfunction

  function void case_widen(eew_e sew, int vl);
    sys_vinstr op;
    gen.strip(sew, 0, vl);
    op = gen.widen();
    op.vd = 4;
    op.vs2 = 2;
    op.vs1 = 3;
    save(4, slot++);
    save(5, slot++);
  endfunction

  // Gather one chosen element
  function void case_gather(eew_e sew, int vl, int index);
    sys_vinstr op;
    gen.strip(sew, 0, vl);
    void'(on_regs(SYS_VAND, FU_ALU, 6, 7, -1, '0));
    void'(on_regs(SYS_VXOR, FU_ALU, 6, 6, -1, 64'(index)));
    op = gen.gather();
    op.vs1 = 6;
    op.vs2 = 9;
    op.vd = 10;
    gen.ops.delete(gen.ops.size() - 2);
    save(10, slot++);
  endfunction

  function void case_slide(eew_e sew, int vl, bit up, int offset);
    sys_vinstr op;
    gen.strip(sew, 0, vl);
    op = gen.slide(up);
    op.vd = 11;
    op.vs2 = 12;
    op.imm = 64'(offset);
    save(11, slot++);
  endfunction

  function void case_compress(eew_e sew, int lmul, int vl);
    sys_vinstr op;
    gen.strip(sew, lmul, vl);
    op = gen.compress();
    op.vd = 16;
    op.vs2 = 24;
    op.vs1 = 13;
    for (int r = 0; r < (1 << max2(0, lmul)); r++) save(16 + r, slot++);
  endfunction

  function void case_compare(eew_e sew, int lmul, int vl);
    sys_vinstr op;
    gen.strip(sew, lmul, vl);
    op = gen.compare();
    op.vd = 14;
    op.vs2 = 16;
    op.vs1 = 24;
    save(14, slot++);
  endfunction

  virtual function void build();
    for (int round = 0; round < 3; round++) begin
      case_narrow(EEW_8, 8);
      case_narrow(EEW_16, 4);
      case_narrow(EEW_32, 4);
      case_narrow(EEW_8, urange(1, 12));
      case_widen(EEW_8, 5);
      case_widen(EEW_32, 3);
      case_widen(EEW_16, urange(1, 6));
      case_gather(EEW_64, 1, 3);
      case_gather(EEW_32, 2, 7);
      case_gather(EEW_8, urange(1, 5), urange(8, 31));
      case_slide(EEW_32, 2, 1'b0, 5);
      case_slide(EEW_16, 3, 1'b1, 1);
      case_slide(EEW_64, 1, 1'b0, 3);
      case_slide(EEW_8, urange(1, 7), chance(50), urange(0, 30));
      case_compress(EEW_16, 0, 5);
      case_compress(EEW_64, 1, 3);
      case_compare(EEW_8, 2, 72);
      case_compare(EEW_16, 0, 3);
      case_compare(EEW_64, 0, 1);
      case_compare(EEW_32, 3, urange(33, 40));
    end
  endfunction
endclass

// I3: the address unit's records full of stores that wait for their release, with masked and
// indexed loads behind them whose beats the issue block presents before the records take them
class sys_review_i3_test extends sys_directed_test;
  `avc_register_test(sys_review_i3_test, "sys_review_i3")

  int setup_ops;
  int stores = 10;
  int beats_held;
  int held_while_full;

  virtual function void more(avc_env env);
    gen.masked_pct = 0;
    gen.region_pages = 4;
    env.knobs.resolve_pct = 100;
  endfunction

  virtual function void build();
    sys_vinstr loads[$];
    sys_vinstr first[$];
    sys_vinstr last[$];
    gen.strip(EEW_32, 0, 8);

    // Mask and indices, resolved before the stores
    void'(gen.compare(1'b1));
    for (int k = 0; k < 3; k++) begin
      sys_vinstr load = gen.memory(1'b1, k == 0 ? MEM_UNIT : MEM_INDEXED, 1, EEW_32);
      load.vd = 24 + k;
      load.masked = k != 1;
      if (k > 0) begin
        gen.ops[gen.ops.size() - 2].vd = 18 + 2 * k;
        load.vs2 = 18 + 2 * k;
      end
      loads.push_back(gen.ops.pop_back());
    end
    setup_ops = gen.ops.size();
    first = gen.ops;
    gen.ops.delete();

    // Stores, then the loads and their readers
    for (int s = 0; s < stores; s++) begin
      sys_vinstr st = gen.memory(1'b0, MEM_UNIT, 1);
      st.base = gen.region + VA_W'(s * 64);
    end
    foreach (loads[k]) begin
      gen.ops.push_back(loads[k]);
      void'(on_regs(SYS_VADD, FU_ALU, 28 + k, loads[k].vd, 27));
    end
    last = gen.ops;
    gen.ops = first;
    foreach (last[i]) gen.ops.push_back(last[i]);
  endfunction

  virtual task run(avc_env env);
    int settle;
    env.wait_reset_done();
    env.scalar.resolve_auto = 1'b0;
    feed(env, 0, setup_ops);
    while (env.scalar.stream.size() > 0 || env.scalar.current != null) env.wait_cycles(1);
    env.scalar.resolve_to(env.scalar.inflight[env.scalar.inflight.size() - 1].stag);
    $display("cycle %0d: mask and index vectors resolved, stores follow unresolved", env.cycle);
    feed(env, setup_ops, gen.ops.size());
    for (settle = 0; settle < 300 && held_while_full < 40; settle++) env.wait_cycles(1);
    $display("cycle %0d: beats held %0d cycles, %0d of them with every record taken; resolving the stores",
             env.cycle, beats_held, held_while_full);
    env.scalar.resolve_auto = 1'b1;
    env.wait_idle();
  endtask

  virtual function void system_cycle(avc_env env, mau_in_t min, mau_out_t mout, issue_out_t iout, logic rst_n);
    super.system_cycle(env, min, mout, iout, rst_n);
    if (rst_n === 1'b1 && iout.opnd_valid === 1'b1 && mout.opnd_ready !== 1'b1) begin
      beats_held++;
      if (mout.instr_ready !== 1'b1) held_while_full++;
    end
  endfunction

  virtual function void extra_report(avc_env env, mau_env menv);
    $display("system: a beat waited %0d cycles, %0d of them while the records were full", beats_held,
             held_while_full);
    env.sb.check(held_while_full > 0, "no beat waited while every record was taken, so the case did not arise");
  endfunction
endclass

// I4: an interrupt stops an LMUL = 8 store whose released pieces wait behind memory backpressure;
// every byte below the stop must reach memory and none at or above it
class sys_review_i4_test extends sys_directed_test;
  `avc_register_test(sys_review_i4_test, "sys_review_i4")

  sys_vinstr store;
  logic [VPN_W-1:0] upper;
  int store_tag = -1;
  int released;
  int accept_cycle = -1;
  int stop = -1;
  bit stopped_store;
  int late_accesses;

  virtual function void more(avc_env env);
    gen.masked_pct = 0;
    gen.region_pages = 4;
    env.scalar.resume = 1'b0;
  endfunction

  virtual function void build();
    gen.strip(EEW_8, 3, 256);
    void'(on_regs(SYS_VADD, FU_ALU, 8, 16, 24));
    store = gen.memory(1'b0, MEM_UNIT, 1);
    store.vd = 8;
    store.base = gen.region + VA_W'(2 * 4096 - 128 - 32 * urange(0, 2));
    upper = (gen.region >> PAGE_W) + VPN_W'(2);
    gen.strip(EEW_32, 0, 8);
    for (int k = 0; k < 3; k++) void'(on_regs(SYS_VXOR, FU_ALU, 1 + k, 4 + k, -1, 64'h33));
  endfunction

  virtual task run(avc_env env);
    env.wait_reset_done();
    menv.map.set_delay(upper, 2000);
    menv.mem.ready_pct = 0;
    $display("cycle %0d: memory held, upper page of the store answers late", env.cycle);
    feed(env, 0, gen.ops.size());
    while (released == 0) env.wait_cycles(1);
    env.wait_cycles(urange(2, 10));
    $display("cycle %0d: store released below %0d; raising the interrupt", env.cycle, released);
    env.scalar.raise_irq();
    while (accept_cycle < 0) env.wait_cycles(1);
    env.wait_cycles(urange(20, 60));
    $display("cycle %0d: memory ready again", env.cycle);
    menv.mem.ready_pct = 100;
    menv.tlb.release_page(upper);
    env.wait_idle();
  endtask

  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    super.observe(env, in, out);
    if (in.rst_n !== 1'b1) return;
    if (store_tag < 0 && bench.entry_of_instr.size() > 0)
      foreach (bench.live_entries[i]) if (bench.live_entries[i].op == store) store_tag = bench.live_entries[i].tag;
    if (out.rel_valid === 1'b1 && int'(out.rel.tag) == store_tag && accept_cycle < 0) released = int'(out.rel.limit);
    if (out.irq_accept_valid === 1'b1 && accept_cycle < 0) begin
      accept_cycle = env.cycle;
      stop = int'(out.irq_accept.vstart);
      stopped_store = int'(out.irq_accept.tag) == store_tag && !out.irq_accept.after && !out.irq_accept.idle;
      $display("cycle %0d: interrupt accepted at tag %0d vstart %0d%s", env.cycle, out.irq_accept.tag, stop,
               out.irq_accept.after ? " after" : "");
    end
  endfunction

  virtual function void system_cycle(avc_env env, mau_in_t min, mau_out_t mout, issue_out_t iout, logic rst_n);
    super.system_cycle(env, min, mout, iout, rst_n);
    if (rst_n === 1'b1 && accept_cycle >= 0 && mout.mem_valid === 1'b1 && min.mem_ready === 1'b1
        && mout.mem.store && int'(mout.mem.tag) == store_tag)
      late_accesses++;
  endfunction

  // Check every byte of the store
  virtual function void extra_report(avc_env env, mau_env menv);
    int wrong = 0;
    env.sb.check(stopped_store, $sformatf("the interrupt did not stop the store (accept at %0d)", accept_cycle));
    env.sb.check(late_accesses > 0, "no store piece released before the accept reached memory after it");
    for (int i = 0; i < 256; i++) begin
      logic [PA_W-1:0] pa = menv.map.paddr(store.base + VA_W'(i));
      logic [7:0] expected = i < stop ? 8'(seq.regs.elem(8, i, EEW_8)) : sys_memory::pattern(pa);
      if (bench.mem.read(pa) !== expected) begin
        wrong++;
        if (wrong <= 4)
          env.sb.fail($sformatf("store byte %0d (stop %0d) holds %h in memory, expected %h", i, stop, bench.mem.read(pa),
                                expected));
      end
    end
    $display("system: store stopped at %0d, %0d pieces reached memory after the accept, %0d of 256 bytes wrong",
             stop, late_accesses, wrong);
  endfunction
endclass

// A load whose vstart lies inside its only group traps at vstart. The group starts below the stop,
// so the VCU owes it and the issue block keeps its step, and the load unit writes nothing.
class sys_trap_at_vstart_test extends sys_directed_test;
  `avc_register_test(sys_trap_at_vstart_test, "sys_trap_at_vstart")

  logic [VPN_W-1:0] faulting;

  virtual function void more(avc_env env);
    gen.masked_pct = 0;
    env.knobs.stall_cycles = 1500;
  endfunction

  virtual function void build();
    sys_vinstr load;
    gen.strip(EEW_32, 0, 8);
    load = gen.memory(1'b1, MEM_UNIT, 1);
    load.vd = 8;
    load.vstart = 3;
    load.base = gen.region + VA_W'(4096 - 12);
    faulting = (gen.region >> PAGE_W) + VPN_W'(1);
    void'(on_regs(SYS_VADD, FU_ALU, 9, 8, 10));
  endfunction

  virtual function void attach(avc_env env, mau_env menv);
    super.attach(env, menv);
    menv.map.set(faulting, 1'b1);
    seq.map_on_trap = 1'b0;
  endfunction

  // Hold the load unit until the trap, so the step must outlive the stop
  virtual task run(avc_env env);
    env.wait_reset_done();
    env.scalar.resume = 1'b0;
    units[FU_LOAD].ready_pct = 0;
    feed(env, 0, gen.ops.size());
    env.wait_idle();
  endtask

  virtual function void extra_report(avc_env env, mau_env menv);
    env.sb.check(seq.stopped_inside_group == 1,
                 $sformatf("%0d loads retired trapped at a vstart inside a group, expected 1", seq.stopped_inside_group));
  endfunction

  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    super.observe(env, in, out);
    if (out.ans_event_valid === 1'b1) begin
      $display("cycle %0d: %s at %0d for tag %0d", env.cycle, out.ans_event.kind.name(), out.ans_event.vstart,
               out.ans_event.tag);
      units[FU_LOAD].ready_pct = 100;
    end
  endfunction
endclass
