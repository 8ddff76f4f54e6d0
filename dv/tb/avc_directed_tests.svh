// Andradite-VCU directed tests

// What the ports showed for one watched instruction
class avc_dir_record;
  avc_instr instr;
  bit started;
  bit tracking;
  bit awaiting_ret;
  int elems;
  int resolved = NEVER;
  int older_clear = -NEVER;
  bit older_pending;

  int first_req[MAX_GROUPS];
  int grant[MAX_GROUPS];
  int cpl[MAX_GROUPS];
  int completions;

  // Translation, with reach[g] the report cycle that moved F to element group g's threshold
  bit elem[MAX_ELEMS];
  int frontier;
  int reach[MAX_GROUPS];
  int clear_cycle = NEVER;
  int first_xlate = NEVER;
  int last_xlate = NEVER;

  int rel_first = -1;
  int rel_limit = -1;
  int rel_done = NEVER;
  int rel_updates;

  int ret_cycle = NEVER;
  retire_t ret;

  function new(avc_instr instr);
    this.instr = instr;
    foreach (first_req[k]) begin
      first_req[k] = NEVER;
      grant[k] = NEVER;
      cpl[k] = NEVER;
      reach[k] = NEVER;
    end
  endfunction

  function int threshold(int g);
    return min2((g + 1) * elems, instr.evl);
  endfunction

  // Dispatch: F starts at min(vstart, evl), and an entry with no elements is cleared
  function void start(int cycle);
    started = 1'b1;
    tracking = 1'b1;
    awaiting_ret = 1'b1;
    elems = elems_per_group(instr.eew);
    frontier = min2(instr.vstart, instr.evl);
    if (!instr.is_memory() || instr.vstart >= instr.evl) clear_cycle = cycle;
    for (int g = 0; g < MAX_GROUPS; g++) if (threshold(g) <= frontier) reach[g] = cycle;
  endfunction

  function void xlate(int cycle, int lo, int hi);
    if (first_xlate == NEVER) first_xlate = cycle;
    last_xlate = cycle;
    for (int i = lo; i <= hi && i < MAX_ELEMS; i++) elem[i] = 1'b1;
  endfunction

  function void settle(int cycle);
    while (frontier < instr.evl && elem[frontier]) frontier++;
    for (int g = 0; g < MAX_GROUPS; g++)
      if (reach[g] == NEVER && threshold(g) <= frontier) reach[g] = cycle;
    if (frontier >= instr.evl && clear_cycle == NEVER) clear_cycle = cycle;
  endfunction

  function int tracked_count();
    return $countones(instr.group_mask);
  endfunction

  function string name();
    return $sformatf("stag %0d tag %0d (%s)", instr.stag, instr.tag, instr.describe());
  endfunction
endclass

// Port observer for the directed tests
class avc_dir_probe;
  avc_dir_record records[$];
  bit horizon_valid;
  scalar_tag_t horizon;

  function avc_dir_record watch(avc_instr instr);
    avc_dir_record record = new(instr);
    records.push_back(record);
    return record;
  endfunction

  function avc_dir_record find(avc_instr instr);
    foreach (records[i]) if (records[i].instr == instr) return records[i];
    return null;
  endfunction

  function void observe(int cycle, avc_in_t in, avc_out_t out);
    if (in.rst_n !== 1'b1) return;

    // Resolution horizon
    if (in.resolve_valid === 1'b1) begin
      horizon_valid = 1'b1;
      horizon = in.resolve_stag;
      foreach (records[i])
        if (records[i].started && records[i].resolved == NEVER && stag_covered(records[i].instr.stag, horizon))
          records[i].resolved = cycle + 1;
    end

    foreach (records[i]) begin
      avc_dir_record r = records[i];
      if (!r.tracking) continue;

      // Requests, grants and completions
      for (int fu = 0; fu < NUM_FUS; fu++) begin
        int k;
        if (in.wr_req_valid[fu] === 1'b1 && in.wr_req[fu].tag == r.instr.tag) begin
          k = int'(in.wr_req[fu].group) * r.instr.nf + int'(in.wr_req[fu].field);
          if (k < MAX_GROUPS) begin
            if (r.first_req[k] == NEVER) r.first_req[k] = cycle;
            if (out.wr_grant[fu] === 1'b1) r.grant[k] = cycle;
          end
        end
        if (in.cpl_valid[fu] === 1'b1 && in.cpl[fu].tag == r.instr.tag) begin
          k = int'(in.cpl[fu].group) * r.instr.nf + int'(in.cpl[fu].field);
          if (k < MAX_GROUPS) r.cpl[k] = cycle;
          r.completions++;
        end
      end

      // Translation reports and the frontier they move
      for (int p = 0; p < XLATE_PORTS; p++)
        if (in.xlate_valid[p] === 1'b1 && in.xlate[p].tag == r.instr.tag && !in.xlate[p].fault)
          r.xlate(cycle, int'(in.xlate[p].lo), int'(in.xlate[p].hi));
      r.settle(cycle);

      // Store release
      if (out.rel_valid === 1'b1 && out.rel.tag == r.instr.tag) begin
        if (r.rel_first < 0) r.rel_first = int'(out.rel.limit);
        r.rel_limit = int'(out.rel.limit);
        r.rel_updates++;
        if (r.rel_limit >= r.instr.evl && r.rel_done == NEVER) r.rel_done = cycle;
      end
    end

    // Start records at dispatch; outputs on a reused tag in that cycle still belong to the older entry
    foreach (records[i]) begin
      avc_dir_record r = records[i];
      if (r.started || !r.instr.dispatched) continue;
      foreach (records[j])
        if (j != i && records[j].tracking && records[j].instr.tag == r.instr.tag)
          records[j].tracking = 1'b0;
      r.start(cycle);
      if (horizon_valid && stag_covered(r.instr.stag, horizon)) r.resolved = cycle + 1;
      foreach (records[j]) begin
        if (j == i || !records[j].started || !records[j].instr.is_memory()) continue;
        if (records[j].instr.disp_cycle >= r.instr.disp_cycle) continue;
        if (records[j].clear_cycle == NEVER) r.older_pending = 1'b1;
        else r.older_clear = max2(r.older_clear, records[j].clear_cycle);
      end
    end

    // Older memory entries that clear later
    foreach (records[i]) begin
      avc_dir_record r = records[i];
      if (!r.started || !r.older_pending) continue;
      r.older_pending = 1'b0;
      foreach (records[j]) begin
        if (j == i || !records[j].started || !records[j].instr.is_memory()) continue;
        if (records[j].instr.disp_cycle >= r.instr.disp_cycle) continue;
        if (records[j].clear_cycle == NEVER) r.older_pending = 1'b1;
        else r.older_clear = max2(r.older_clear, records[j].clear_cycle);
      end
    end

    // Retire record, matched on both tags
    if (out.ret_valid === 1'b1)
      foreach (records[i]) begin
        avc_dir_record r = records[i];
        if (!r.awaiting_ret || r.instr.tag != out.ret.tag || r.instr.stag != out.ret.stag) continue;
        r.ret_cycle = cycle;
        r.ret = out.ret;
        r.awaiting_ret = 1'b0;
        r.tracking = 1'b0;
      end
  endfunction
endclass

// Base of the directed tests: quiet models, a probe and common checks
class avc_dir_test extends avc_test;
  avc_dir_probe probe = new();
  int checks;

  // Models without random delays, so every latency can be checked
  function void quiet_knobs(avc_env env);
    env.knobs.random_traffic = 1'b0;
    env.knobs.disp_gap_pct = 0;
    env.knobs.resolve_pct = 100;
    env.knobs.resolve_delay_max = 0;
    env.knobs.query_pct = 0;
    env.knobs.fu_wait_max = 0;
    env.knobs.fu_cpl_delay_max = 2;
    env.knobs.fu_withdraw_pct = 0;
    env.knobs.fu_hold_max = 1000000;
    env.knobs.fu_oldest_pct = 100;
    env.knobs.lsu_port_pct = 100;
    env.knobs.lsu_fast = 1'b0;
    env.knobs.lsu_delay_max = 6;
    env.knobs.lsu_split_pct = 30;
    env.knobs.chain_pct = 0;
    env.knobs.max_cycles = 200000;
  endfunction

  function avc_dir_record send(avc_env env, avc_instr instr);
    env.scalar.push(instr);
    return probe.watch(instr);
  endfunction

  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    probe.observe(env.cycle, in, out);
  endfunction

  function void expect_true(avc_env env, bit cond, string msg);
    checks++;
    env.sb.check(cond, msg);
  endfunction

  // Ranges [lo, hi] covering [first, last] in pieces, in a shuffled or reversed order
  function void plan_out_of_order(avc_instr instr, int pieces, int first_gap, bit reverse);
    avc_xlate_step steps[$];
    int lo;
    int size;
    if (instr.vstart >= instr.evl) return;
    lo = instr.vstart;
    size = max2(1, (instr.evl - instr.vstart + pieces - 1) / pieces);
    while (lo < instr.evl) begin
      steps.push_back(avc_instr::xlate_range(lo, min2(instr.evl - 1, lo + size - 1), urange(0, 2)));
      lo += size;
    end
    if (reverse) steps.reverse();
    else steps.shuffle();
    steps[0].gap = first_gap;
    instr.xlate_steps = steps;
  endfunction

  // Every request granted within the stated latency of its last condition
  function void check_grant_latency(avc_env env, avc_dir_record r);
    for (int k = 0; k < MAX_GROUPS; k++) begin
      int due;
      int g;
      if (!r.instr.group_mask[k] || r.first_req[k] == NEVER) continue;
      g = k / r.instr.nf;
      due = r.first_req[k];
      if (r.instr.op_class != FU_STORE) begin
        due = max2(due, r.resolved);
        if (r.older_pending) due = NEVER;
        else if (r.older_clear != -NEVER) due = max2(due, r.older_clear + 2);
        if (r.instr.op_class == FU_LOAD) due = r.reach[g] == NEVER ? NEVER : max2(due, r.reach[g] + 3);
      end
      if (due == NEVER) continue;
      expect_true(env, r.grant[k] != NEVER && r.grant[k] <= due,
                  $sformatf("group %0d of %s granted at %0d, due by %0d (request %0d, resolved %0d, older cleared %0d, frontier reached %0d)",
                            k, r.name(), r.grant[k], due, r.first_req[k], r.resolved,
                            r.older_clear, r.reach[g]));
    end
  endfunction

  // Retired complete with its own vl after every tracked group, and a store after its release
  function void check_retired(avc_env env, avc_dir_record r);
    int last_cpl = -1;
    expect_true(env, r.ret_cycle != NEVER, {"never retired: ", r.name()});
    if (r.ret_cycle == NEVER) return;
    expect_true(env, r.ret.outcome == RET_COMPLETE && r.ret.vstart == '0 && int'(r.ret.vl) == r.instr.vl,
                $sformatf("retire record outcome %0d vstart %0d vl %0d for %s", r.ret.outcome,
                          r.ret.vstart, r.ret.vl, r.name()));
    for (int k = 0; k < MAX_GROUPS; k++) begin
      if (!r.instr.group_mask[k]) continue;
      expect_true(env, r.grant[k] != NEVER, $sformatf("group %0d of %s never granted", k, r.name()));
      expect_true(env, r.cpl[k] != NEVER && r.cpl[k] < r.ret_cycle,
                  $sformatf("group %0d of %s completed at %0d, retire record at %0d", k, r.name(),
                            r.cpl[k], r.ret_cycle));
      last_cpl = max2(last_cpl, r.cpl[k]);
    end
    expect_true(env, r.completions == r.tracked_count(),
                $sformatf("%0d completions for %0d tracked groups of %s", r.completions,
                          r.tracked_count(), r.name()));
    if (r.instr.is_memory() && r.instr.vstart < r.instr.evl)
      expect_true(env, r.clear_cycle != NEVER && r.clear_cycle < r.ret_cycle,
                  $sformatf("%s retired at %0d, translations cleared it at %0d", r.name(), r.ret_cycle,
                            r.clear_cycle));
    if (r.instr.op_class == FU_STORE && r.instr.vstart < r.instr.evl) begin
      expect_true(env, r.rel_done != NEVER && r.ret_cycle >= r.rel_done,
                  $sformatf("store %s retired at %0d, release reached evl at %0d (limit %0d)",
                            r.name(), r.ret_cycle, r.rel_done, r.rel_limit));
      expect_true(env, r.rel_first > r.instr.vstart,
                  $sformatf("first release limit %0d of %s not above vstart", r.rel_first, r.name()));
    end
  endfunction

  function void check_all(avc_env env);
    foreach (probe.records[i]) begin
      check_retired(env, probe.records[i]);
      check_grant_latency(env, probe.records[i]);
    end
  endfunction

  function void summary(avc_env env);
    $display("directed checks: %0d instructions watched, %0d checks", probe.records.size(), checks);
  endfunction
endclass

// Short-tail and fractional-LMUL loads at every EEW
class avc_dir_short_tail_test extends avc_dir_test;
  `avc_register_test(avc_dir_short_tail_test, "dir_short_tail")

  avc_dir_record loads[$];

  virtual function void configure(avc_env env);
    quiet_knobs(env);
  endfunction

  virtual task run(avc_env env);
    for (int e = 0; e < 4; e++) begin
      eew_e eew = eew_e'(e);
      int per_group = elems_per_group(eew);
      int lengths[$];
      lengths = '{per_group - 1, per_group + 1, 3 * per_group - 1, 7 * per_group + 1,
                  max2(1, per_group / 2 - 1), 1};
      if (per_group >= 8) lengths.push_back(per_group / 8 + 1);
      $display("cycle %0d: short tails at EEW %0d, vl %p", env.cycle, 8 << e, lengths);
      foreach (lengths[i]) begin
        avc_instr load = avc_instr::mem(FU_LOAD, MEM_UNIT, eew, lengths[i]);
        avc_instr user = avc_instr::arith(FU_ALU, eew, lengths[i]);
        avc_instr store = avc_instr::mem(FU_STORE, MEM_UNIT, eew, lengths[i]);
        plan_out_of_order(load, 2, 6, 1'b1);
        plan_out_of_order(store, 3, 4, 1'b0);
        loads.push_back(send(env, load));
        void'(send(env, user));
        void'(send(env, store));
        env.wait_retired(store);
      end
    end
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    check_all(env);

    // The short last group is granted once F reaches evl
    foreach (loads[i]) begin
      avc_dir_record r = loads[i];
      int last = (r.instr.evl - 1) / r.elems;
      expect_true(env, r.grant[last] != NEVER && r.grant[last] > r.clear_cycle &&
                  r.grant[last] <= max2(r.clear_cycle + 3, r.first_req[last]),
                  $sformatf("short last group %0d of %s granted at %0d, cleared at %0d", last,
                            r.name(), r.grant[last], r.clear_cycle));
    end
    summary(env);
  endfunction
endclass

// Resume with vstart at or above vl for every op class, and vstart inside the body
class avc_dir_resume_vstart_test extends avc_dir_test;
  `avc_register_test(avc_dir_resume_vstart_test, "dir_resume_vstart")

  avc_dir_record empty[$];

  virtual function void configure(avc_env env);
    quiet_knobs(env);
  endfunction

  virtual task run(avc_env env);
    int lengths[$];
    int starts[$];
    lengths = '{8, 8, 0, 200, 1, 20, 64};
    starts = '{8, 10, 5, 255, 1, 3, 63};
    for (int c = 0; c < 5; c++) begin
      op_class_e cls = op_class_e'(c);
      $display("cycle %0d: resume cases for %s", env.cycle, cls.name());
      foreach (lengths[i]) begin
        avc_instr instr;
        avc_instr user;
        avc_dir_record r;
        if (is_memory_class(cls)) begin
          instr = avc_instr::mem(cls, MEM_UNIT, EEW_32, lengths[i], starts[i]);
          plan_out_of_order(instr, 2, 5, 1'b1);
        end else begin
          instr = avc_instr::arith(cls, EEW_32, lengths[i], starts[i]);
        end
        user = avc_instr::arith(FU_ALU, EEW_16, 16);
        r = send(env, instr);
        void'(send(env, user));
        if (instr.vstart >= instr.evl) empty.push_back(r);
        env.wait_retired(user);
      end

      // A mask-producing instruction resumed past vl has no group either
      begin
        avc_instr compare = avc_instr::arith(cls == FU_MAC ? FU_MAC : FU_ALU, EEW_8, 12, 12, GRP_SINGLE);
        empty.push_back(send(env, compare));
        env.wait_retired(compare);
      end
    end
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    check_all(env);
    foreach (empty[i]) begin
      avc_dir_record r = empty[i];
      expect_true(env, r.instr.group_mask == '0, {"groups tracked for ", r.name()});
      expect_true(env, r.first_xlate == NEVER, {"translation reported for ", r.name()});
      expect_true(env, r.ret_cycle != NEVER && r.ret_cycle - r.instr.disp_cycle <= 6,
                  $sformatf("%s dispatched at %0d, retire record at %0d", r.name(),
                            r.instr.disp_cycle, r.ret_cycle));
    end
    summary(env);
  endfunction
endclass

// Whole-register and mask loads and stores, vl = 0, short and full
class avc_dir_whole_mask_test extends avc_dir_test;
  `avc_register_test(avc_dir_whole_mask_test, "dir_whole_mask")

  avc_dir_record whole[$];
  avc_dir_record masks[$];

  virtual function void configure(avc_env env);
    quiet_knobs(env);
  endfunction

  virtual task run(avc_env env);
    int whole_eew[$];
    int whole_regs[$];
    int whole_vl[$];
    int mask_lengths[$];
    whole_eew = '{0, 2, 1, 3, 0, 3, 0, 2};
    whole_regs = '{8, 1, 2, 4, 8, 8, 1, 2};
    whole_vl = '{0, 0, 3, 32, 256, 0, 0, 5};
    mask_lengths = '{0, 256, 17, 8, 255, 1, 9};
    for (int c = 0; c < 2; c++) begin
      op_class_e cls = c == 0 ? FU_LOAD : FU_STORE;
      $display("cycle %0d: whole-register and mask %s", env.cycle, cls.name());
      // Whole-register stores always use EEW 8
      foreach (whole_regs[i]) begin
        eew_e eew = cls == FU_STORE ? EEW_8 : eew_e'(whole_eew[i]);
        avc_instr instr = avc_instr::mem(cls, MEM_WHOLE, eew, whole_vl[i], 0, whole_regs[i]);
        if (i % 2 == 1) plan_out_of_order(instr, 4, 3, 1'b0);
        whole.push_back(send(env, instr));
        void'(send(env, avc_instr::arith(FU_MAC, EEW_32, 8)));
      end
      // A mask access with vl 0 is sent alone, so it is the head at once
      foreach (mask_lengths[i]) begin
        avc_instr instr = avc_instr::mem(cls, MEM_MASK, EEW_8, mask_lengths[i]);
        if (i % 2 == 0) plan_out_of_order(instr, 2, 4, 1'b1);
        if (mask_lengths[i] == 0) env.wait_idle();
        masks.push_back(send(env, instr));
        if (mask_lengths[i] == 0) env.wait_retired(instr);
      end
      env.wait_idle();
    end
  endtask

  virtual function void final_check(avc_env env);
    check_all(env);
    foreach (whole[i]) begin
      avc_dir_record r = whole[i];
      int registers = r.instr.whole_regs;
      expect_true(env, r.instr.evl == registers * elems_per_group(r.instr.eew),
                  $sformatf("evl %0d for %0d registers: %s", r.instr.evl, registers, r.name()));
      expect_true(env, r.instr.group_mask == MAX_GROUPS'((1 << registers) - 1),
                  $sformatf("groups %b for %0d registers: %s", r.instr.group_mask, registers, r.name()));
    end
    foreach (masks[i]) begin
      avc_dir_record r = masks[i];
      expect_true(env, r.instr.evl == (r.instr.vl + 7) / 8, {"mask evl: ", r.name()});
      if (r.instr.vl == 0)
        expect_true(env, r.ret_cycle != NEVER && r.first_xlate == NEVER && r.ret_cycle - r.instr.disp_cycle <= 6,
                    {"vlm/vsm with vl 0 not retired at once: ", r.name()});
      if (r.instr.vl == 256)
        expect_true(env, r.frontier == 32 && r.clear_cycle != NEVER,
                    $sformatf("vl 256 mask access reached F %0d: %s", r.frontier, r.name()));
    end
    summary(env);
  endfunction
endclass

// Segment loads and stores with translations out of order
class avc_dir_segment_test extends avc_dir_test;
  `avc_register_test(avc_dir_segment_test, "dir_segment")

  virtual function void configure(avc_env env);
    quiet_knobs(env);
  endfunction

  virtual task run(avc_env env);
    int fields[$];
    int eews[$];
    int lengths[$];
    fields = '{2, 3, 4, 5, 6, 7, 8, 8, 2, 4, 3};
    eews = '{0, 1, 2, 3, 0, 1, 2, 0, 3, 1, 0};
    lengths = '{100, 20, 16, 3, 32, 9, 8, 1, 13, 31, 64};
    for (int c = 0; c < 2; c++) begin
      op_class_e cls = c == 0 ? FU_LOAD : FU_STORE;
      $display("cycle %0d: segment %ss", env.cycle, cls.name());
      foreach (fields[i]) begin
        avc_instr instr = avc_instr::mem(cls, MEM_UNIT, eew_e'(eews[i]), lengths[i], 0, fields[i]);
        if ($countones(instr.group_mask) != fields[i] * ((lengths[i] - 1) / elems_per_group(instr.eew) + 1))
          $fatal(1, "segment case %0d does not fit %0d groups", i, MAX_GROUPS);
        plan_out_of_order(instr, 4, 4, i % 3 == 0);
        void'(send(env, instr));
        void'(send(env, avc_instr::arith(FU_ALU, eew_e'(eews[i]), lengths[i])));
        if (i % 2 == 1) env.wait_idle();
      end
      env.wait_idle();
    end

    // Resumed segment load
    begin
      avc_instr instr = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_16, 30, 20, 4);
      plan_out_of_order(instr, 3, 3, 1'b1);
      void'(send(env, instr));
    end
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    check_all(env);
    foreach (probe.records[i]) begin
      avc_dir_record r = probe.records[i];
      int groups;
      if (!r.instr.is_memory()) continue;
      groups = (r.instr.evl - 1) / r.elems - r.instr.vstart / r.elems + 1;
      expect_true(env, r.tracked_count() == groups * r.instr.nf,
                  $sformatf("%0d tracked groups for %0d element groups of %0d fields: %s", r.tracked_count(),
                            groups, r.instr.nf, r.name()));
    end
    summary(env);
  endfunction
endclass

// A chained consumer dispatched into the slot of its retiring producer, table full
class avc_dir_chain_retire_test extends avc_dir_test;
  `avc_register_test(avc_dir_chain_retire_test, "dir_chain_retire")

  avc_instr heads[$];
  avc_instr consumers[$];
  avc_instr followers[$];
  int live_errors;

  virtual function void configure(avc_env env);
    quiet_knobs(env);
  endfunction

  virtual task run(avc_env env);
    op_class_e classes[$];
    classes = '{FU_ALU, FU_LOAD, FU_STORE, FU_MAC, FU_PERM};
    foreach (classes[c]) begin
      avc_instr head;
      avc_instr consumer;
      avc_instr follower;
      if (is_memory_class(classes[c])) head = avc_instr::mem(classes[c], MEM_UNIT, EEW_32, 16);
      else head = avc_instr::arith(classes[c], EEW_32, 16);
      head.hold_requests = 1'b1;
      void'(send(env, head));
      for (int i = 0; i < NUM_ENTRIES - 1; i++) void'(send(env, avc_instr::arith(FU_ALU, EEW_8, 16)));
      env.wait_dispatched(head);
      while (env.model.size() < NUM_ENTRIES) env.wait_cycles(1);
      $display("cycle %0d: table full behind head %s", env.cycle, head.describe());

      // The consumer names the head; the follower names the slot the consumer will take
      consumer = avc_instr::arith(FU_ALU, EEW_32, 16);
      consumer.chain_to(head);
      consumer.hold_requests = 1'b1;
      follower = avc_instr::arith(FU_MAC, EEW_32, 16);
      follower.chain_valid = 1'b1;
      follower.chain_tag = head.tag;
      void'(send(env, consumer));
      void'(send(env, follower));
      heads.push_back(head);
      consumers.push_back(consumer);
      followers.push_back(follower);
      env.wait_cycles(5);
      head.hold_requests = 1'b0;
      env.wait_dispatched(follower);
      env.wait_cycles(6);
      consumer.hold_requests = 1'b0;
      env.wait_idle();
    end
  endtask

  // Chain levels against the expected liveness
  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    super.observe(env, in, out);
    foreach (consumers[i]) begin
      avc_instr consumer = consumers[i];
      avc_instr follower = followers[i];

      // The consumer never waits on the slot it took over
      if (consumer.dispatched && !consumer.retired && env.cycle > consumer.disp_cycle &&
          (out.chain_live[consumer.tag] !== 1'b0 || out.chain_groups[consumer.tag] !== '1)) begin
        live_errors++;
        if (live_errors <= 5)
          expect_true(env, 1'b0, $sformatf("consumer %s: o_chain_live %b o_chain_groups %b, expected 0 and all ones",
                                           consumer.describe(), out.chain_live[consumer.tag],
                                           out.chain_groups[consumer.tag]));
      end

      // The follower waits on the consumer, which is held in flight
      if (follower.dispatched && env.cycle == follower.disp_cycle + 1)
        expect_true(env, out.chain_live[follower.tag] === 1'b1 &&
                    (out.chain_groups[follower.tag] & consumer.group_mask) === '0,
                    $sformatf("follower %s: o_chain_live %b o_chain_groups %b while %s is held",
                              follower.describe(), out.chain_live[follower.tag],
                              out.chain_groups[follower.tag], consumer.describe()));
    end
  endfunction

  virtual function void final_check(avc_env env);
    check_all(env);
    foreach (heads[i]) begin
      expect_true(env, consumers[i].tag == heads[i].tag,
                  $sformatf("consumer took tag %0d, head held %0d", consumers[i].tag, heads[i].tag));
      expect_true(env, consumers[i].disp_cycle + env.model.ret_lag == heads[i].ret_cycle,
                  $sformatf("consumer dispatched at %0d, head retire record at %0d", consumers[i].disp_cycle,
                            heads[i].ret_cycle));
    end
    summary(env);
  endfunction
endclass

// Whole-register moves and scalar-result instructions with short and zero vl
class avc_dir_moves_test extends avc_dir_test;
  `avc_register_test(avc_dir_moves_test, "dir_moves")

  avc_dir_record moves[$];
  avc_dir_record scalars[$];

  virtual function void configure(avc_env env);
    quiet_knobs(env);
  endfunction

  virtual task run(avc_env env);
    int lengths[$];
    lengths = '{0, 3, 256};
    $display("cycle %0d: whole-register moves", env.cycle);
    for (int n = 0; n < 4; n++)
      for (int e = 0; e < 4; e++)
        foreach (lengths[i]) begin
          avc_instr move = avc_instr::arith(FU_ALU, eew_e'(e), lengths[i]);
          move.whole_regs = 1 << n;
          move.update();
          moves.push_back(send(env, move));
        end
    env.wait_idle();

    $display("cycle %0d: vmv.x.s, vfmv.f.s, vcpop.m and vfirst.m", env.cycle);
    for (int e = 0; e < 4; e++) begin
      scalars.push_back(send(env, avc_instr::arith(FU_ALU, eew_e'(e), 0, 0, GRP_SCALAR)));
      scalars.push_back(send(env, avc_instr::arith(FU_MAC, eew_e'(e), 0, 0, GRP_SCALAR)));
      scalars.push_back(send(env, avc_instr::arith(FU_ALU, eew_e'(e), 5, 0, GRP_SCALAR)));
    end
    begin
      avc_instr load = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_8, 8);
      avc_instr pop = avc_instr::arith(FU_ALU, EEW_8, 0, 0, GRP_SCALAR);
      plan_out_of_order(load, 2, 5, 1'b1);
      void'(send(env, load));
      env.wait_dispatched(load);
      pop.chain_to(load);
      scalars.push_back(send(env, pop));
    end
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    check_all(env);
    foreach (moves[i]) begin
      avc_dir_record r = moves[i];
      int registers = r.instr.whole_regs;
      expect_true(env, r.instr.evl == registers * VLEN / (8 << int'(r.instr.eew)),
                  $sformatf("evl %0d: %s", r.instr.evl, r.name()));
      expect_true(env, r.instr.group_mask == MAX_GROUPS'((1 << registers) - 1),
                  $sformatf("groups %b: %s", r.instr.group_mask, r.name()));
    end
    foreach (scalars[i])
      expect_true(env, scalars[i].instr.group_mask == MAX_GROUPS'(1) && scalars[i].cpl[0] != NEVER,
                  {"scalar result group 0 not tracked or not completed: ", scalars[i].name()});
    summary(env);
  endfunction
endclass

// A store whose groups complete long before its translations
class avc_dir_store_release_test extends avc_dir_test;
  `avc_register_test(avc_dir_store_release_test, "dir_store_release")

  avc_dir_record stores[$];
  avc_dir_record late[$];

  virtual function void configure(avc_env env);
    quiet_knobs(env);
  endfunction

  function avc_instr late_store(eew_e eew, int vl, int vstart, int delay);
    avc_instr store = avc_instr::mem(FU_STORE, MEM_UNIT, eew, vl, vstart);
    plan_out_of_order(store, 3, delay, 1'b1);
    return store;
  endfunction

  virtual task run(avc_env env);
    $display("cycle %0d: stores with late translations", env.cycle);
    late.push_back(send(env, late_store(EEW_32, 64, 0, 25)));
    env.wait_idle();
    late.push_back(send(env, late_store(EEW_8, 61, 5, 20)));
    env.wait_idle();
    late.push_back(send(env, late_store(EEW_64, 7, 0, 30)));
    void'(send(env, avc_instr::arith(FU_ALU, EEW_64, 7)));
    env.wait_idle();

    // Two stores back to back, the younger translated first
    begin
      avc_instr older = late_store(EEW_16, 100, 0, 30);
      avc_instr younger = late_store(EEW_16, 50, 0, 5);
      late.push_back(send(env, older));
      stores.push_back(send(env, younger));
      void'(send(env, avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_16, 20)));
    end
    env.wait_idle();

    // Full-length store, one element at a time at the end
    begin
      avc_instr store = avc_instr::mem(FU_STORE, MEM_UNIT, EEW_8, 256);
      store.xlate_steps.push_back(avc_instr::xlate_range(0, 253, 20));
      store.xlate_steps.push_back(avc_instr::xlate_range(255, 255, 6));
      store.xlate_steps.push_back(avc_instr::xlate_range(254, 254, 6));
      late.push_back(send(env, store));
    end
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    check_all(env);
    foreach (stores[i]) late.push_back(stores[i]);
    foreach (late[i]) begin
      avc_dir_record r = late[i];
      int last_cpl = -1;
      for (int k = 0; k < MAX_GROUPS; k++) if (r.instr.group_mask[k]) last_cpl = max2(last_cpl, r.cpl[k]);
      if (i < late.size() - stores.size())
        expect_true(env, last_cpl < r.last_xlate,
                  $sformatf("scenario missed: groups of %s completed at %0d, last translation at %0d", r.name(),
                            last_cpl, r.last_xlate));
      expect_true(env, r.rel_done != NEVER && r.ret_cycle >= r.rel_done && r.ret_cycle > r.clear_cycle,
                  $sformatf("%s: last completion %0d, cleared %0d, release at evl %0d, retire record %0d",
                            r.name(), last_cpl, r.clear_cycle, r.rel_done, r.ret_cycle));
    end
    summary(env);
  endfunction
endclass

// Younger arithmetic granted within 2 cycles of the report that clears the older load
class avc_dir_grant_latency_test extends avc_dir_test;
  `avc_register_test(avc_dir_grant_latency_test, "dir_grant_latency")

  avc_dir_record users[$];
  int measured;

  virtual function void configure(avc_env env);
    quiet_knobs(env);
  endfunction

  virtual task run(avc_env env);
    op_class_e user_classes[$];
    user_classes = '{FU_ALU, FU_MAC, FU_PERM};
    foreach (user_classes[u]) begin
      $display("cycle %0d: %s behind loads and stores", env.cycle, user_classes[u].name());

      // One load, two reports
      begin
        avc_instr load = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, 32);
        load.xlate_steps.push_back(avc_instr::xlate_range(0, 15, 10));
        load.xlate_steps.push_back(avc_instr::xlate_range(16, 31, 6));
        void'(send(env, load));
        users.push_back(send(env, avc_instr::arith(user_classes[u], EEW_32, 32)));
      end
      env.wait_idle();

      // Two loads, the older cleared last
      begin
        avc_instr first = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_8, 64);
        avc_instr second = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_16, 20);
        first.xlate_steps.push_back(avc_instr::xlate_range(0, 63, 14));
        second.xlate_steps.push_back(avc_instr::xlate_range(0, 19, 3));
        void'(send(env, first));
        void'(send(env, second));
        users.push_back(send(env, avc_instr::arith(user_classes[u], EEW_8, 24)));
      end
      env.wait_idle();

      // Two reports in one cycle clear the load
      begin
        avc_instr load = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_64, 12);
        avc_xlate_step second_half = avc_instr::xlate_range(0, 5, 0);
        second_half.same_cycle = 1'b1;
        load.xlate_steps.push_back(avc_instr::xlate_range(6, 11, 9));
        load.xlate_steps.push_back(second_half);
        void'(send(env, load));
        users.push_back(send(env, avc_instr::arith(user_classes[u], EEW_64, 12)));
      end
      env.wait_idle();

      // An older store
      begin
        avc_instr store = avc_instr::mem(FU_STORE, MEM_UNIT, EEW_32, 40);
        store.xlate_steps.push_back(avc_instr::xlate_range(20, 39, 8));
        store.xlate_steps.push_back(avc_instr::xlate_range(0, 19, 5));
        void'(send(env, store));
        users.push_back(send(env, avc_instr::arith(user_classes[u], EEW_32, 40)));
      end
      env.wait_idle();
    end
  endtask

  virtual function void final_check(avc_env env);
    check_all(env);
    foreach (users[i]) begin
      avc_dir_record r = users[i];
      int first = 0;

      // The unit may request its groups in any order
      for (int k = 0; k < MAX_GROUPS; k++) if (r.first_req[k] < r.first_req[first]) first = k;
      expect_true(env, r.first_req[first] != NEVER && r.first_req[first] < r.older_clear,
                  $sformatf("scenario missed: %s requested at %0d, older memory cleared at %0d", r.name(),
                            r.first_req[first], r.older_clear));
      expect_true(env, r.grant[first] > r.older_clear && r.grant[first] <= r.older_clear + 2,
                  $sformatf("group %0d of %s granted at %0d, older memory cleared by the report at %0d",
                            first, r.name(), r.grant[first], r.older_clear));
      measured++;
    end
    $display("grant latency measured behind %0d loads and stores", measured);
    summary(env);
  endfunction
endclass
