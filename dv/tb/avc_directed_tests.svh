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
  int last_wait[MAX_GROUPS];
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
      last_wait[k] = -NEVER;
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
            else r.last_wait[k] = cycle;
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

  // Every request granted when presented at or after the stated latency of its last condition
  // The FU may withdraw a request for an older entry's group, so the check looks at every
  // ungranted cycle and not only at the first request.
  function void check_grant_latency(avc_env env, avc_dir_record r);
    for (int k = 0; k < MAX_GROUPS; k++) begin
      int due;
      int g;
      if (!r.instr.group_mask[k] || r.first_req[k] == NEVER) continue;
      g = k / r.instr.nf;
      due = -NEVER;
      if (r.instr.op_class != FU_STORE) begin
        due = max2(due, r.resolved);
        if (r.older_pending) due = NEVER;
        else if (r.older_clear != -NEVER) due = max2(due, r.older_clear + 2);
        if (r.instr.op_class == FU_LOAD) due = r.reach[g] == NEVER ? NEVER : max2(due, r.reach[g] + 3);
      end
      if (due == NEVER) continue;
      expect_true(env, r.grant[k] != NEVER && (r.last_wait[k] == -NEVER || r.last_wait[k] < due),
                  $sformatf("group %0d of %s granted at %0d, refused at %0d, due from %0d (request %0d, resolved %0d, older cleared %0d, frontier reached %0d)",
                            k, r.name(), r.grant[k], r.last_wait[k], due, r.first_req[k], r.resolved,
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

// Pin log and checks shared by the trap, trim and flush tests
class avc_dir_trap_base extends avc_dir_test;
  int event_cycles[$];
  answer_t events_seen[$];
  int kill_cycles[$];
  logic [NUM_ENTRIES-1:0] kill_masks[$];
  int xlate_cycles[$];
  xlate_t xlates_seen[$];
  bit ready_seen[int];
  int grant_cycles[$];
  vcu_tag_t grant_tags[$];
  int grant_groups[$];
  int grant_fields[$];
  int grant_limits[$];
  int rel_cycles[$];
  release_t rels_seen[$];
  logic [ERR_W-1:0] last_err;

  // Flush presented in cycle flush_at
  int flush_at = -1;
  scalar_tag_t flush_tag;

  // Figures printed at the end
  string figures[$];

  function void trap_knobs(avc_env env);
    quiet_knobs(env);
    env.scalar.refetch = 1'b0;
    env.scalar.resume = 1'b0;
  endfunction

  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    super.observe(env, in, out);
    if (in.rst_n !== 1'b1) return;
    ready_seen[env.cycle] = out.disp_ready === 1'b1;
    last_err = out.err_status;
    if (out.ans_event_valid === 1'b1) begin
      event_cycles.push_back(env.cycle);
      events_seen.push_back(out.ans_event);
    end
    if (out.kill_valid === 1'b1) begin
      kill_cycles.push_back(env.cycle);
      kill_masks.push_back(out.kill_mask);
    end
    for (int p = 0; p < XLATE_PORTS; p++)
      if (in.xlate_valid[p] === 1'b1) begin
        xlate_cycles.push_back(env.cycle);
        xlates_seen.push_back(in.xlate[p]);
      end
    for (int fu = 0; fu < NUM_FUS; fu++)
      if (in.wr_req_valid[fu] === 1'b1 && out.wr_grant[fu] === 1'b1) begin
        grant_cycles.push_back(env.cycle);
        grant_tags.push_back(in.wr_req[fu].tag);
        grant_groups.push_back(int'(in.wr_req[fu].group));
        grant_fields.push_back(int'(in.wr_req[fu].field));
        grant_limits.push_back(int'(out.wr_elem_limit[fu]));
      end
    if (out.rel_valid === 1'b1) begin
      rel_cycles.push_back(env.cycle);
      rels_seen.push_back(out.rel);
    end
    if (flush_at >= 0 && env.cycle == flush_at - 1) env.scalar.flush(flush_tag);
  endfunction

  // Cycle of the first report for instr with this fault bit and low element, or NEVER
  function int report_cycle(avc_instr instr, bit fault, int lo);
    foreach (xlate_cycles[i])
      if (xlate_cycles[i] >= instr.disp_cycle && xlates_seen[i].tag == instr.tag &&
          xlates_seen[i].fault == fault && int'(xlates_seen[i].lo) == lo)
        return xlate_cycles[i];
    return NEVER;
  endfunction

  // Translation reports for instr between its dispatch and its record
  function int count_reports(avc_instr instr);
    int count;
    foreach (xlate_cycles[i])
      if (xlate_cycles[i] >= instr.disp_cycle && xlates_seen[i].tag == instr.tag &&
          (!instr.retired || xlate_cycles[i] < instr.ret_cycle))
        count++;
    return count;
  endfunction

  function int kill_index(int cycle);
    foreach (kill_cycles[i]) if (kill_cycles[i] == cycle) return i;
    return -1;
  endfunction

  // Killed by the decision of cycle X, and named in the broadcast of X + 1
  function void expect_squashed(avc_env env, avc_instr instr, int decision, string what);
    int k;
    expect_true(env, instr.dispatched, {what, ": never dispatched: ", instr.describe()});
    if (!instr.dispatched) return;
    expect_true(env, instr.squashed && instr.kill_cycle == decision && !instr.retired,
                $sformatf("%s: squashed %0b in cycle %0d, expected a kill decided in %0d: %s", what,
                          instr.squashed, instr.kill_cycle, decision, instr.describe()));
    k = kill_index(decision + 1);
    expect_true(env, k >= 0 && kill_masks[k][instr.tag] === 1'b1,
                $sformatf("%s: tag %0d not in the kill broadcast of cycle %0d: %s", what, instr.tag,
                          decision + 1, instr.describe()));
  endfunction

  function void expect_survived(avc_env env, avc_instr instr, string what);
    expect_true(env, instr.dispatched && !instr.squashed && instr.retired && instr.ret.outcome == RET_COMPLETE,
                $sformatf("%s: dispatched %0b squashed %0b retired %0b outcome %0d: %s", what,
                          instr.dispatched, instr.squashed, instr.retired, instr.ret.outcome,
                          instr.describe()));
  endfunction

  // Trap or trim event of the instruction with every field
  function void expect_event(avc_env env, avc_instr instr, answer_kind_e kind, int vstart, int vl,
                             logic [CAUSE_W-1:0] cause, logic [TVAL_W-1:0] tval, string what);
    answer_t ev = instr.answer;
    expect_true(env, instr.event_cycle >= 0, {what, ": no event for ", instr.describe()});
    if (instr.event_cycle < 0) return;
    expect_true(env, ev.kind == kind && ev.stag == instr.stag && ev.tag == instr.tag &&
                int'(ev.vstart) == vstart && int'(ev.vl) == vl && ev.cause == cause && ev.tval == tval,
                $sformatf("%s: event %s stag %0d tag %0d vstart %0d vl %0d cause %0d tval %h, expected %s %0d %0d %0d %0d %0d %h",
                          what, ev.kind.name(), ev.stag, ev.tag, ev.vstart, ev.vl, ev.cause, ev.tval,
                          kind.name(), instr.stag, instr.tag, vstart, vl, cause, tval));
  endfunction

  function void expect_record(avc_env env, avc_instr instr, retire_outcome_e outcome, int vstart, int vl,
                              string what);
    expect_true(env, instr.retired && instr.ret.outcome == outcome && int'(instr.ret.vstart) == vstart &&
                int'(instr.ret.vl) == vl,
                $sformatf("%s: retired %0b outcome %s vstart %0d vl %0d, expected %s %0d %0d: %s", what,
                          instr.retired, instr.ret.outcome.name(), instr.ret.vstart, instr.ret.vl,
                          outcome.name(), vstart, vl, instr.describe()));
  endfunction

  // Event latency from the report that settled the fault; returns the figure
  function int expect_latency(avc_env env, avc_instr instr, int trigger, string what);
    int latency;
    if (instr.event_cycle < 0 || trigger == NEVER) begin
      expect_true(env, 1'b0, $sformatf("%s: no latency, event %0d report %0d", what, instr.event_cycle,
                                       trigger));
      return -1;
    end
    latency = instr.event_cycle - trigger;
    expect_true(env, latency >= 1 && latency <= 4,
                $sformatf("%s: event %0d cycles after the settling report of cycle %0d", what, latency,
                          trigger));
    figures.push_back($sformatf("%s: trap event %0d cycles after the settling report", what, latency));
    return latency;
  endfunction

  // First cycle at or after from with o_disp_ready high
  function int ready_from(int from);
    for (int c = from; ready_seen.exists(c); c++) if (ready_seen[c]) return c;
    return NEVER;
  endfunction

  // Highest release limit the store saw while it was live
  function int max_release(avc_instr instr);
    int highest = -1;
    foreach (rel_cycles[i])
      if (rels_seen[i].tag == instr.tag && rel_cycles[i] > instr.disp_cycle &&
          (!instr.retired || rel_cycles[i] < instr.ret_cycle) &&
          (!instr.squashed || rel_cycles[i] <= instr.kill_cycle + 1))
        highest = max2(highest, int'(rels_seen[i].limit));
    return highest;
  endfunction

  function void print_figures(avc_env env);
    foreach (figures[i]) $display("figure: %s", figures[i]);
    summary(env);
  endfunction
endclass

// Indexed loads whose lower fault is reported after a higher one
class avc_dir_lower_fault_later_test extends avc_dir_trap_base;
  `avc_register_test(avc_dir_lower_fault_later_test, "dir_lower_fault_later")

  virtual function void configure(avc_env env);
    trap_knobs(env);
  endfunction

  // Fault at high first, every element below it but low cleared, then the fault at low
  task lower_after_higher(avc_env env, eew_e eew, eew_e index_eew, int vl, int low, int high, int late_gap,
                          bit paired);
    avc_instr load = avc_instr::mem(FU_LOAD, MEM_INDEXED, eew, vl);
    avc_instr user = avc_instr::arith(FU_ALU, eew, vl);
    avc_instr store = avc_instr::mem(FU_STORE, MEM_UNIT, eew, vl);
    logic [TVAL_W-1:0] high_tval = 64'h0000_0040_0000_0000 | TVAL_W'(high);
    logic [TVAL_W-1:0] low_tval = 64'h0000_0020_0000_0000 | TVAL_W'(low);
    avc_xlate_step step;
    int trigger;
    string what;
    what = $sformatf("indexed load vl %0d, fault at %0d then %0d%s", vl, high, low,
                     paired ? " beside the last clear" : "");
    $display("cycle %0d: %s", env.cycle, what);
    load.idx_eew = index_eew;
    load.update();

    // Higher fault, then the elements around the lower one
    load.xlate_steps.push_back(avc_instr::xlate_fault(high, CAUSE_LOAD_PAGE, high_tval, 4));
    if (high - low > 1) load.xlate_steps.push_back(avc_instr::xlate_range(low + 1, high - 1, 1));
    if (high + 1 < vl) load.xlate_steps.push_back(avc_instr::xlate_range(high + 1, vl - 1, 1));
    if (paired && low > 0) begin
      load.xlate_steps.push_back(avc_instr::xlate_range(0, low - 1, late_gap));
      step = avc_instr::xlate_fault(low, CAUSE_LOAD_ACCESS, low_tval, 0);
      step.same_cycle = 1'b1;
    end else begin
      if (low > 0) load.xlate_steps.push_back(avc_instr::xlate_range(0, low - 1, 1));
      step = avc_instr::xlate_fault(low, CAUSE_LOAD_ACCESS, low_tval, late_gap);
    end
    load.xlate_steps.push_back(step);
    void'(send(env, load));
    void'(send(env, user));
    void'(send(env, store));
    env.wait_idle();

    // The trap names the lower element, never before its report
    trigger = report_cycle(load, 1'b1, low);
    expect_event(env, load, ANS_TRAP, low, vl, CAUSE_LOAD_ACCESS, low_tval, what);
    expect_true(env, load.event_cycle > trigger,
                $sformatf("%s: event in cycle %0d, lower fault reported in %0d", what, load.event_cycle, trigger));
    void'(expect_latency(env, load, trigger, what));
    expect_record(env, load, RET_TRAPPED, low, vl, what);
    expect_squashed(env, user, load.event_cycle - 1, what);
    expect_squashed(env, store, load.event_cycle - 1, what);
  endtask

  // Random plan from the LSU model with a higher fault reported first
  task random_plan(avc_env env, int vl, int low, int high);
    eew_e eew = eew_e'(urange(0, 3));
    avc_instr load = avc_instr::mem(FU_LOAD, MEM_INDEXED, eew, min2(vl, MAX_GROUPS * elems_per_group(eew)));
    avc_instr user = avc_instr::arith(FU_MAC, EEW_32, 8);
    string what;
    load.idx_eew = eew_e'(urange(0, 3));
    load.update();
    if (load.evl <= high) high = load.evl - 1;
    if (high <= low) return;
    load.fault_elem = low;
    load.fault_higher = high;
    load.fault_cause = CAUSE_LOAD_PAGE;
    load.fault_tval = 64'h1000 + TVAL_W'(low);
    void'(send(env, load));
    what = $sformatf("random plan, %s, faults %0d and %0d", load.describe(), high, low);
    $display("cycle %0d: %s", env.cycle, what);
    void'(send(env, user));
    env.wait_idle();
    expect_event(env, load, ANS_TRAP, low, load.vl, CAUSE_LOAD_PAGE, 64'h1000 + TVAL_W'(low), what);
    expect_record(env, load, RET_TRAPPED, low, load.vl, what);
    expect_squashed(env, user, load.event_cycle - 1, what);
  endtask

  virtual task run(avc_env env);
    lower_after_higher(env, EEW_32, EEW_16, 32, 12, 20, 8, 1'b0);
    lower_after_higher(env, EEW_8, EEW_8, 200, 100, 180, 15, 1'b1);
    lower_after_higher(env, EEW_64, EEW_8, 16, 0, 15, 5, 1'b0);
    lower_after_higher(env, EEW_16, EEW_64, 48, 31, 32, 3, 1'b1);
    lower_after_higher(env, EEW_8, EEW_32, 256, 1, 255, 20, 1'b0);
    for (int i = 0; i < 8; i++) begin
      int low = urange(0, 40);
      random_plan(env, urange(low + 2, 64), low, urange(low + 1, low + 20));
    end
  endtask

  virtual function void final_check(avc_env env);
    print_figures(env);
  endfunction
endclass

// Fault-only-first with the fault at element 0, at vstart and later
class avc_dir_fof_zero_vs_later_test extends avc_dir_trap_base;
  `avc_register_test(avc_dir_fof_zero_vs_later_test, "dir_fof_zero_vs_later")

  virtual function void configure(avc_env env);
    trap_knobs(env);
  endfunction

  task fof_case(avc_env env, eew_e eew, int vl, int vstart, int fault, bit report_above);
    avc_instr load = avc_instr::mem(FU_LOAD, MEM_FOF, eew, vl, vstart);
    avc_instr user = avc_instr::arith(FU_ALU, eew, vl);
    avc_instr next_load = avc_instr::mem(FU_LOAD, MEM_UNIT, eew, vl);
    logic [TVAL_W-1:0] tval = 64'h0000_0080_0000_0000 | TVAL_W'(fault);
    int trigger;
    string what;
    what = $sformatf("vle%0dff vl %0d vstart %0d, fault at %0d", 8 << int'(eew), vl, vstart, fault);
    $display("cycle %0d: %s", env.cycle, what);
    if (fault > vstart) load.xlate_steps.push_back(avc_instr::xlate_range(vstart, fault - 1, 3));
    load.xlate_steps.push_back(avc_instr::xlate_fault(fault, CAUSE_LOAD_PAGE, tval, 2));
    if (report_above && fault + 1 < load.evl)
      load.xlate_steps.push_back(avc_instr::xlate_range(fault + 1, load.evl - 1, 0));
    void'(send(env, load));
    void'(send(env, user));
    void'(send(env, next_load));
    env.wait_idle();

    // Trap at element 0, trim to vl = f otherwise
    trigger = report_cycle(load, 1'b1, fault);
    if (fault == 0) begin
      expect_event(env, load, ANS_TRAP, 0, vl, CAUSE_LOAD_PAGE, tval, what);
      expect_record(env, load, RET_TRAPPED, 0, vl, what);
    end else begin
      expect_event(env, load, ANS_TRIM, 0, fault, '0, '0, what);
      expect_record(env, load, RET_TRIMMED, 0, fault, what);
    end
    void'(expect_latency(env, load, trigger, what));
    expect_squashed(env, user, load.event_cycle - 1, what);
    expect_squashed(env, next_load, load.event_cycle - 1, what);
  endtask

  virtual task run(avc_env env);
    fof_case(env, EEW_16, 40, 0, 0, 1'b0);
    fof_case(env, EEW_16, 40, 0, 21, 1'b0);
    fof_case(env, EEW_16, 40, 9, 9, 1'b1);
    fof_case(env, EEW_16, 40, 9, 30, 1'b0);
    fof_case(env, EEW_8, 256, 0, 0, 1'b1);
    fof_case(env, EEW_64, 5, 0, 4, 1'b0);
    fof_case(env, EEW_32, 64, 0, 1, 1'b1);
    fof_case(env, EEW_8, 255, 254, 254, 1'b0);
  endtask

  virtual function void final_check(avc_env env);
    print_figures(env);
  endfunction
endclass

// Timing of one trap scenario, measured with no kill beside it
class avc_dir_timing;
  int settle_after_dispatch = -1;
  int event_after_settle = -1;

  function bit known();
    return settle_after_dispatch >= 0 && event_after_settle >= 0;
  endfunction

  // Decision cycle X predicted from the dispatch cycle of M
  function int decision(int disp_cycle);
    return disp_cycle + settle_after_dispatch + event_after_settle - 1;
  endfunction
endclass

// A scalar flush older or younger than M in the cycle of M's trap decision
class avc_dir_flush_trap_test extends avc_dir_trap_base;
  bit older;
  avc_dir_timing timing = new();
  int hits;

  virtual function void configure(avc_env env);
    trap_knobs(env);
  endfunction

  // Branch point A, trapping load M, younger Y1 and Y2; offset is the flush cycle minus X
  task scenario(avc_env env, bit calibrate, int offset);
    avc_instr branch = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_instr load = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, 32);
    avc_instr first = avc_instr::arith(FU_MAC, EEW_32, 32);
    avc_instr second = avc_instr::mem(FU_STORE, MEM_UNIT, EEW_32, 16);
    avc_instr killer;
    scalar_tag_t point;
    int settle;
    int decision;
    string what;
    what = calibrate ? "calibration" : $sformatf("flush %s than M at X%s%0d", older ? "older" : "younger",
                                                  offset < 0 ? "" : "+", offset);
    $display("cycle %0d: %s", env.cycle, what);
    load.xlate_steps.push_back(avc_instr::xlate_range(0, 9, 6));
    load.xlate_steps.push_back(avc_instr::xlate_fault(10, CAUSE_LOAD_PAGE, 64'h10, 2));
    void'(send(env, branch));
    void'(send(env, load));
    void'(send(env, first));
    void'(send(env, second));
    point = older ? branch.stag : first.stag;
    env.scalar.branch(point);
    env.wait_dispatched(load);

    // Flush in the cycle predicted from the calibration
    if (!calibrate) begin
      flush_tag = point;
      flush_at = timing.decision(load.disp_cycle) + offset;
    end
    env.wait_cycles(40);
    if (calibrate) env.scalar.branch_done();
    env.wait_idle();
    flush_at = -1;

    settle = report_cycle(load, 1'b1, 10);
    if (calibrate) begin
      timing.settle_after_dispatch = settle - load.disp_cycle;
      timing.event_after_settle = load.event_cycle - settle;
      expect_event(env, load, ANS_TRAP, 10, 32, CAUSE_LOAD_PAGE, 64'h10, what);
      void'(expect_latency(env, load, settle, what));
      figures.push_back($sformatf("calibration: fault settles %0d cycles after dispatch, decision %0d cycles after that",
                                  timing.settle_after_dispatch, timing.event_after_settle - 1));
      return;
    end
    decision = timing.decision(load.disp_cycle);
    expect_true(env, settle - load.disp_cycle == timing.settle_after_dispatch,
                $sformatf("%s: scenario missed, fault reported %0d cycles after dispatch, calibrated %0d", what,
                          settle - load.disp_cycle, timing.settle_after_dispatch));
    expect_survived(env, branch, what);

    // Older flush: M and everything younger go, and the event only when the decision came first
    if (older) begin
      expect_squashed(env, load, decision + offset, what);
      expect_squashed(env, first, offset <= 0 ? decision + offset : decision, what);
      expect_squashed(env, second, offset <= 0 ? decision + offset : decision, what);
      if (offset <= 0) begin
        expect_true(env, load.event_cycle < 0,
                    $sformatf("%s: event in cycle %0d for M, which the flush removed", what, load.event_cycle));
        if (offset == 0) begin
          int k = kill_index(decision + 1);
          hits++;
          expect_true(env, k >= 0 && kill_masks[k] == (NUM_ENTRIES'(1) << load.tag | NUM_ENTRIES'(1) << first.tag |
                                                       NUM_ENTRIES'(1) << second.tag),
                      $sformatf("%s: kill mask %b in cycle %0d", what, k >= 0 ? kill_masks[k] : '0, decision + 1));
        end
      end else begin
        expect_event(env, load, ANS_TRAP, 10, 32, CAUSE_LOAD_PAGE, 64'h10, what);
      end
      return;
    end

    // Younger flush: the event goes out and the kills merge
    expect_event(env, load, ANS_TRAP, 10, 32, CAUSE_LOAD_PAGE, 64'h10, what);
    expect_record(env, load, RET_TRAPPED, 10, 32, what);
    expect_true(env, load.event_cycle == decision + 1,
                $sformatf("%s: event in cycle %0d, predicted %0d", what, load.event_cycle, decision + 1));
    expect_squashed(env, first, decision, what);
    expect_squashed(env, second, offset < 0 ? decision + offset : decision, what);
    if (offset == 0) begin
      int k = kill_index(decision + 1);
      hits++;
      expect_true(env, k >= 0 && kill_masks[k] == (NUM_ENTRIES'(1) << first.tag | NUM_ENTRIES'(1) << second.tag),
                  $sformatf("%s: kill mask %b in cycle %0d", what, k >= 0 ? kill_masks[k] : '0, decision + 1));
      expect_true(env, kill_index(decision + 2) < 0, {what, ": second kill broadcast after the merged one"});
    end
  endtask

  virtual task run(avc_env env);
    scenario(env, 1'b1, 0);
    if (!timing.known()) begin
      expect_true(env, 1'b0, "calibration measured nothing");
      return;
    end
    scenario(env, 1'b0, 0);
    scenario(env, 1'b0, -1);
    scenario(env, 1'b0, 1);
    scenario(env, 1'b0, 0);
  endtask

  virtual function void final_check(avc_env env);
    expect_true(env, hits >= 2, $sformatf("flush met the trap decision in %0d scenarios", hits));
    print_figures(env);
  endfunction
endclass

class avc_dir_flush_with_trap_older_test extends avc_dir_flush_trap_test;
  `avc_register_test(avc_dir_flush_with_trap_older_test, "dir_flush_with_trap_older")
  function new();
    older = 1'b1;
  endfunction
endclass

class avc_dir_flush_with_trap_younger_test extends avc_dir_flush_trap_test;
  `avc_register_test(avc_dir_flush_with_trap_younger_test, "dir_flush_with_trap_younger")
  function new();
    older = 1'b0;
  endfunction
endclass

// Kill and dispatch in one cycle, for each kill source
class avc_dir_kill_dispatch_test extends avc_dir_trap_base;
  int source;
  avc_dir_timing timing = new();
  int hits;
  int refills;

  virtual function void configure(avc_env env);
    trap_knobs(env);
    env.knobs.fu_cpl_delay_max = 0;
  endfunction

  function string source_name();
    case (source)
      0: return "trap";
      1: return "trim";
      default: return "flush";
    endcase
  endfunction

  // Load M that traps or trims at element 12
  function avc_instr make_load();
    avc_instr load = avc_instr::mem(FU_LOAD, source == 1 ? MEM_FOF : MEM_UNIT, EEW_32, 32);
    load.xlate_steps.push_back(avc_instr::xlate_range(0, 11, NUM_ENTRIES + 4));
    load.xlate_steps.push_back(avc_instr::xlate_fault(12, CAUSE_LOAD_PAGE, 64'h12, 2));
    return load;
  endfunction

  task calibrate(avc_env env);
    avc_instr load = make_load();
    int settle;
    $display("cycle %0d: %s calibration", env.cycle, source_name());
    void'(send(env, load));
    void'(send(env, avc_instr::arith(FU_ALU, EEW_32, 32)));
    env.wait_idle();
    settle = report_cycle(load, 1'b1, 12);
    timing.settle_after_dispatch = settle - load.disp_cycle;
    timing.event_after_settle = load.event_cycle - settle;
    void'(expect_latency(env, load, settle, {source_name(), " calibration"}));
  endtask

  // The target is presented in cycle X + offset, X the kill decision
  task scenario(avc_env env, int offset, int other_count);
    avc_instr load;
    avc_instr branch;
    avc_instr target = avc_instr::arith(FU_MAC, EEW_16, 48);
    avc_instr others[$];
    int decision;
    string what;
    what = $sformatf("%s with the target presented at X%s%0d, %0d entries in the table", source_name(),
                     offset < 0 ? "" : "+", offset, other_count + 2);
    $display("cycle %0d: %s", env.cycle, what);
    if (source < 2) begin
      load = make_load();
      void'(send(env, load));
    end else begin
      branch = avc_instr::arith(FU_ALU, EEW_32, 8);
      void'(send(env, branch));
    end
    for (int i = 0; i < other_count; i++) begin
      avc_instr other = avc_instr::arith(FU_ALU, EEW_8, 16);
      other.hold_requests = source == 2;
      others.push_back(other);
      void'(send(env, other));
    end
    if (source == 2) begin
      env.scalar.branch(branch.stag);
      env.wait_dispatched(others.size() > 0 ? others[$] : branch);
      // Leave the target room for its wake hint before the flush
      env.wait_cycles(3);
      decision = env.cycle + 1 + max2(env.knobs.wake_lead, 0);
      flush_tag = branch.stag;
      flush_at = decision;
    end else begin
      env.wait_dispatched(others.size() > 0 ? others[$] : load);
      decision = timing.decision(load.disp_cycle);
      expect_true(env, env.cycle < decision + offset, {what, ": scenario missed, table filled too late"});
    end
    env.scalar.pause_until = decision + offset;
    void'(send(env, target));
    env.wait_cycles(30);
    foreach (others[i]) others[i].hold_requests = 1'b0;
    env.wait_idle();
    flush_at = -1;
    env.scalar.pause_until = 0;

    // Decision cycle as the ports showed it
    if (source < 2) begin
      expect_true(env, load.event_cycle == decision + 1,
                  $sformatf("%s: event in cycle %0d, predicted %0d", what, load.event_cycle, decision + 1));
      if (source == 0) expect_record(env, load, RET_TRAPPED, 12, 32, what);
      else expect_record(env, load, RET_TRIMMED, 0, 12, what);
    end else begin
      expect_survived(env, branch, what);
    end
    foreach (others[i]) expect_squashed(env, others[i], decision, what);
    $display("cycle %0d: %s: decision %0d, target accepted in %0d", env.cycle, what, decision, target.disp_cycle);

    // Dispatched in or before X: killed and broadcast; after X: held off by the drain
    if (target.disp_cycle <= decision) begin
      if (target.disp_cycle == decision) hits++;
      expect_squashed(env, target, decision, what);
    end else begin
      expect_true(env, target.disp_cycle >= decision + 1 + KILL_DRAIN,
                  $sformatf("%s: target dispatched in %0d, inside the drain after the kill of %0d", what,
                            target.disp_cycle, decision));
      expect_survived(env, target, what);
    end
  endtask

  // Full table whose head retires in X, so the target refills the head's slot in the kill cycle
  task refill_scenario(avc_env env, int release_before);
    avc_instr head = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_instr load = make_load();
    avc_instr target = avc_instr::arith(FU_MAC, EEW_16, 48);
    avc_instr others[$];
    int decision;
    string what;
    what = $sformatf("%s on a full table, head released %0d cycles before X", source_name(), release_before);
    $display("cycle %0d: %s", env.cycle, what);
    head.hold_requests = 1'b1;
    void'(send(env, head));
    void'(send(env, load));
    for (int i = 0; i < NUM_ENTRIES - 2; i++) begin
      avc_instr other = avc_instr::arith(FU_PERM, EEW_8, 16);
      others.push_back(other);
      void'(send(env, other));
    end
    env.wait_dispatched(others[$]);
    decision = timing.decision(load.disp_cycle);
    env.scalar.pause_until = decision;
    void'(send(env, target));
    while (env.cycle < decision - release_before) env.wait_cycles(1);
    head.hold_requests = 1'b0;
    env.wait_idle();
    env.scalar.pause_until = 0;

    expect_survived(env, head, what);
    expect_true(env, load.event_cycle == decision + 1,
                $sformatf("%s: event in cycle %0d, predicted %0d", what, load.event_cycle, decision + 1));
    foreach (others[i]) expect_squashed(env, others[i], decision, what);
    if (target.disp_cycle <= decision) begin
      if (target.disp_cycle == decision && head.ret_cycle - env.model.ret_lag == decision) begin
        refills++;
        expect_true(env, target.tag == head.tag,
                    $sformatf("%s: target took tag %0d, the retiring head held %0d", what, target.tag, head.tag));
      end
      expect_squashed(env, target, decision, what);
    end else begin
      expect_survived(env, target, what);
    end
  endtask

  virtual task run(avc_env env);
    if (source < 2) begin
      calibrate(env);
      if (!timing.known()) begin
        expect_true(env, 1'b0, "calibration measured nothing");
        return;
      end
      figures.push_back($sformatf("%s decided %0d cycles after the settling report", source_name(),
                                  timing.event_after_settle - 1));
    end
    scenario(env, 0, 1);
    scenario(env, -1, 1);
    scenario(env, 1, 1);
    scenario(env, 0, 0);
    scenario(env, 0, NUM_ENTRIES - 2);
    if (source < 2) for (int d = 1; d <= 4; d++) refill_scenario(env, d);
  endtask

  virtual function void final_check(avc_env env);
    expect_true(env, hits >= 3, $sformatf("kill and dispatch met in %0d scenarios", hits));
    figures.push_back($sformatf("kill and dispatch met in %0d scenarios", hits));
    if (source < 2) begin
      expect_true(env, refills >= 1, "no scenario refilled the retiring head's slot in the kill cycle");
      figures.push_back($sformatf("dispatch into the retiring head's slot in the kill cycle in %0d scenarios", refills));
    end
    print_figures(env);
  endfunction
endclass

class avc_dir_kill_dispatch_trap_test extends avc_dir_kill_dispatch_test;
  `avc_register_test(avc_dir_kill_dispatch_trap_test, "dir_kill_dispatch_trap")
  function new();
    source = 0;
  endfunction
endclass

class avc_dir_kill_dispatch_trim_test extends avc_dir_kill_dispatch_test;
  `avc_register_test(avc_dir_kill_dispatch_trim_test, "dir_kill_dispatch_trim")
  function new();
    source = 1;
  endfunction
endclass

class avc_dir_kill_dispatch_flush_test extends avc_dir_kill_dispatch_test;
  `avc_register_test(avc_dir_kill_dispatch_flush_test, "dir_kill_dispatch_flush")
  function new();
    source = 2;
  endfunction
endclass

// Resumes with vstart at or above vl next to traps and trims
class avc_dir_resume_vstart_ge_vl_test extends avc_dir_trap_base;
  `avc_register_test(avc_dir_resume_vstart_ge_vl_test, "dir_resume_vstart_ge_vl")

  avc_instr resumed[$];

  virtual function void configure(avc_env env);
    trap_knobs(env);
    env.knobs.resume_past_vl_pct = 100;
  endfunction

  function avc_instr faulting_load(mem_mode_e mode, eew_e eew, int vl, int vstart, int fault);
    avc_instr load = avc_instr::mem(FU_LOAD, mode, eew, vl, vstart);
    if (fault > vstart) load.xlate_steps.push_back(avc_instr::xlate_range(vstart, fault - 1, 3));
    load.xlate_steps.push_back(avc_instr::xlate_fault(fault, CAUSE_LOAD_PAGE, 64'h5000 + TVAL_W'(fault), 1));
    return load;
  endfunction

  // An empty copy must retire at once, complete, with vstart 0 and its own vl
  function void expect_empty(avc_env env, avc_instr instr, string what);
    expect_record(env, instr, RET_COMPLETE, 0, instr.vl, what);
    expect_true(env, count_reports(instr) == 0 && instr.group_mask == '0,
                {what, ": translation or groups for an empty entry: ", instr.describe()});
    resumed.push_back(instr);
  endfunction

  virtual task run(avc_env env);
    // Trap at 20, resumed with vl cut to 16, then a younger load that traps at 3
    begin
      avc_instr load = faulting_load(MEM_UNIT, EEW_32, 32, 0, 20);
      avc_instr copy = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, 16, 20);
      avc_instr next_load = faulting_load(MEM_STRIDED, EEW_32, 24, 0, 3);
      avc_instr user = avc_instr::arith(FU_ALU, EEW_32, 24);
      $display("cycle %0d: load resumed at 20 with vl 16, then a trap at 3", env.cycle);
      void'(send(env, load));
      env.wait_retired(load);
      void'(send(env, copy));
      void'(send(env, next_load));
      void'(send(env, user));
      env.wait_idle();
      expect_event(env, load, ANS_TRAP, 20, 32, CAUSE_LOAD_PAGE, 64'h5014, "trap at 20");
      expect_empty(env, copy, "load resumed at 20 with vl 16");
      expect_true(env, copy.event_cycle < 0, "event for an empty entry");
      expect_event(env, next_load, ANS_TRAP, 3, 24, CAUSE_LOAD_PAGE, 64'h5003, "trap at 3 behind an empty entry");
      void'(expect_latency(env, next_load, report_cycle(next_load, 1'b1, 3), "trap at 3 behind an empty entry"));
      expect_squashed(env, user, next_load.event_cycle - 1, "trap at 3 behind an empty entry");
    end

    // Empty store older than a trimming load
    begin
      avc_instr store = avc_instr::mem(FU_STORE, MEM_UNIT, EEW_16, 8, 8);
      avc_instr load = faulting_load(MEM_FOF, EEW_16, 24, 0, 5);
      avc_instr user = avc_instr::arith(FU_MAC, EEW_16, 24);
      $display("cycle %0d: empty store ahead of a trim at 5", env.cycle);
      void'(send(env, store));
      void'(send(env, load));
      void'(send(env, user));
      env.wait_idle();
      expect_empty(env, store, "store with vstart 8 and vl 8");
      expect_event(env, load, ANS_TRIM, 0, 5, '0, '0, "trim at 5 behind an empty store");
      expect_record(env, load, RET_TRIMMED, 0, 5, "trim at 5 behind an empty store");
      expect_squashed(env, user, load.event_cycle - 1, "trim at 5 behind an empty store");
    end

    // Empty fault-only-first load, then one that faults at its vstart
    begin
      avc_instr empty = avc_instr::mem(FU_LOAD, MEM_FOF, EEW_8, 10, 10);
      avc_instr load = faulting_load(MEM_FOF, EEW_8, 30, 10, 10);
      $display("cycle %0d: empty fault-only-first load, then a fault at vstart 10", env.cycle);
      void'(send(env, empty));
      void'(send(env, load));
      env.wait_idle();
      expect_empty(env, empty, "fault-only-first load with vstart 10 and vl 10");
      expect_event(env, load, ANS_TRIM, 0, 10, '0, '0, "fault at vstart 10");
      expect_record(env, load, RET_TRIMMED, 0, 10, "fault at vstart 10");
    end

    // Arithmetic resumed at vl behind a trap is killed, then sent again
    begin
      avc_instr load = faulting_load(MEM_INDEXED, EEW_64, 16, 0, 7);
      avc_instr at_vl = avc_instr::arith(FU_ALU, EEW_64, 16, 16);
      avc_instr past_vl = avc_instr::arith(FU_PERM, EEW_64, 4, 9, GRP_SINGLE);
      avc_instr again;
      $display("cycle %0d: arithmetic with vstart at and past vl behind a trap", env.cycle);
      void'(send(env, load));
      void'(send(env, at_vl));
      void'(send(env, past_vl));
      env.wait_idle();
      expect_squashed(env, at_vl, load.event_cycle - 1, "vstart 16 vl 16 behind a trap");
      expect_squashed(env, past_vl, load.event_cycle - 1, "vstart 9 vl 4 behind a trap");
      again = at_vl.clone();
      void'(send(env, again));
      env.wait_idle();
      expect_empty(env, again, "vstart 16 vl 16 sent again");
    end

    // The scalar core resumes trapped loads with vl cut below vstart
    env.scalar.resume = 1'b1;
    for (int i = 0; i < 6; i++) begin
      eew_e eew = eew_e'(i % 4);
      avc_instr load = avc_instr::mem(FU_LOAD, i % 2 ? MEM_STRIDED : MEM_UNIT, eew,
                                      urange(8, min2(64, MAX_GROUPS * elems_per_group(eew))));
      load.fault_elem = urange(1, load.evl - 1);
      $display("cycle %0d: %s faults at %0d and is resumed past vl", env.cycle, load.describe(), load.fault_elem);
      void'(send(env, load));
      void'(send(env, avc_instr::arith(FU_ALU, EEW_32, 8)));
      env.wait_idle();
      expect_record(env, load, RET_TRAPPED, load.fault_elem, load.vl, "trap before a resume past vl");
      expect_true(env, load.refetch != null, {"no resumed copy of ", load.describe()});
      if (load.refetch != null) begin
        expect_true(env, load.refetch.vstart >= load.refetch.vl,
                    {"resumed copy not past vl: ", load.refetch.describe()});
        expect_empty(env, load.refetch, "copy resumed past vl");
      end
    end
    env.scalar.resume = 1'b0;
  endtask

  virtual function void final_check(avc_env env);
    figures.push_back($sformatf("%0d empty entries retired complete", resumed.size()));
    print_figures(env);
  endfunction
endclass

// Trap at the head of a full table with its lower groups still owed
class avc_dir_reserved_slot_test extends avc_dir_trap_base;
  `avc_register_test(avc_dir_reserved_slot_test, "dir_reserved_slot")

  virtual function void configure(avc_env env);
    trap_knobs(env);
    env.knobs.stag_gap_max = 1;
    env.knobs.stall_cycles = 1000;
  endfunction

  // Groups of instr granted before cycle limit
  function int grants_before(avc_instr instr, int limit);
    int count;
    foreach (grant_cycles[i])
      if (grant_cycles[i] > instr.disp_cycle && grant_cycles[i] < limit && grant_tags[i] == instr.tag) count++;
    return count;
  endfunction

  // Full table behind a load whose granted lower groups wait for the partial group at the stop
  task in_flight(avc_env env);
    avc_instr head = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_8, 256);
    avc_instr behind[$];
    avc_dir_record r;
    int settle;
    int ready;
    int granted = 0;
    string what = "full table, lower groups granted and in flight at the trap";
    $display("cycle %0d: %s", env.cycle, what);
    head.cpl_order = '{6, 0, 1, 2, 3, 4, 5};
    head.xlate_steps.push_back(avc_instr::xlate_range(0, 199, 24));
    head.xlate_steps.push_back(avc_instr::xlate_fault(200, CAUSE_LOAD_ACCESS, 64'hc8, 4));
    r = send(env, head);
    for (int i = 0; i < NUM_ENTRIES - 1; i++) begin
      avc_instr other = avc_instr::arith(FU_MAC, EEW_16, 16);
      behind.push_back(other);
      void'(send(env, other));
    end
    env.wait_idle();
    settle = report_cycle(head, 1'b1, 200);
    ready = ready_from(head.event_cycle);
    for (int k = 0; k < 6; k++) if (r.grant[k] < head.event_cycle) granted++;
    expect_true(env, granted >= 2 && behind[$].disp_cycle < settle,
                $sformatf("scenario missed: %0d groups granted before the event, table full in %0d, settled in %0d",
                          granted, behind[$].disp_cycle, settle));
    expect_event(env, head, ANS_TRAP, 200, 256, CAUSE_LOAD_ACCESS, 64'hc8, what);
    void'(expect_latency(env, head, settle, what));
    expect_record(env, head, RET_TRAPPED, 200, 256, what);
    foreach (behind[i]) expect_squashed(env, behind[i], head.event_cycle - 1, what);
    expect_true(env, ready != NEVER && ready - head.event_cycle <= 16,
                $sformatf("%s: o_disp_ready high %0d cycles after the trap event", what, ready - head.event_cycle));
    figures.push_back($sformatf("%s: %0d groups in flight, table empty and accepting %0d cycles after the event, record %0d cycles after it",
                                what, granted, ready - head.event_cycle, head.ret_cycle - head.event_cycle));
  endtask

  virtual task run(avc_env env);
    avc_instr head;
    avc_instr behind[$];
    avc_instr fresh[$];
    avc_instr extra;
    int settle;
    int ready;
    int retire;

    in_flight(env);

    // Full table behind a load that faults at 200 with no group written yet
    head = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_8, 256);
    head.hold_requests = 1'b1;
    head.xlate_steps.push_back(avc_instr::xlate_range(0, 199, 30));
    head.xlate_steps.push_back(avc_instr::xlate_fault(200, CAUSE_LOAD_PAGE, 64'hc8, 1));
    $display("cycle %0d: full table behind a load that faults at 200", env.cycle);
    void'(send(env, head));
    for (int i = 0; i < NUM_ENTRIES - 1; i++) begin
      avc_instr other = avc_instr::arith(FU_ALU, EEW_32, 8);
      other.hold_requests = 1'b1;
      behind.push_back(other);
      void'(send(env, other));
    end
    while (head.event_cycle < 0 && !head.squashed) env.wait_cycles(1);
    env.wait_cycles(1);
    settle = report_cycle(head, 1'b1, 200);
    expect_true(env, behind[$].disp_cycle < settle,
                $sformatf("scenario missed: table full in cycle %0d, fault settled in %0d", behind[$].disp_cycle,
                          settle));
    expect_event(env, head, ANS_TRAP, 200, 256, CAUSE_LOAD_PAGE, 64'hc8, "trap at 200 on a full table");
    void'(expect_latency(env, head, settle, "trap at 200 on a full table"));
    foreach (behind[i]) expect_squashed(env, behind[i], head.event_cycle - 1, "entry behind the trap");

    // Fifteen new entries fit beside the reserved entry; the sixteenth waits for its retirement
    for (int i = 0; i < NUM_ENTRIES - 1; i++) begin
      avc_instr other = avc_instr::arith(i % 2 ? FU_MAC : FU_ALU, EEW_32, 32);
      fresh.push_back(other);
      void'(send(env, other));
    end
    extra = avc_instr::arith(FU_PERM, EEW_32, 8);
    void'(send(env, extra));
    env.wait_dispatched(fresh[$]);
    env.wait_cycles(30);
    expect_true(env, !extra.dispatched, "sixteenth entry dispatched while the reserved slot is held");
    head.hold_requests = 1'b0;
    env.wait_idle();

    ready = ready_from(head.event_cycle);
    retire = head.ret_cycle - env.model.ret_lag;
    figures.push_back($sformatf("table empty and accepting %0d cycles after the trap event (%0d after the settling report)",
                                ready - head.event_cycle, ready - settle));
    expect_true(env, ready != NEVER && ready - head.event_cycle <= 16,
                $sformatf("o_disp_ready high %0d cycles after the trap event", ready - head.event_cycle));
    expect_true(env, fresh[0].disp_cycle <= head.event_cycle + 16,
                $sformatf("first new entry dispatched %0d cycles after the trap event",
                          fresh[0].disp_cycle - head.event_cycle));
    expect_record(env, head, RET_TRAPPED, 200, 256, "reserved entry");
    expect_true(env, fresh[$].disp_cycle < retire && extra.disp_cycle >= retire,
                $sformatf("fifteenth new entry dispatched in %0d, sixteenth in %0d, reserved entry retired in %0d",
                          fresh[$].disp_cycle, extra.disp_cycle, retire));
    begin
      int waiting = 0;
      foreach (fresh[i]) begin
        avc_dir_record r = probe.find(fresh[i]);
        if (r != null && r.first_req[0] < retire) waiting++;
        expect_true(env, grants_before(fresh[i], retire + 1) == 0,
                    $sformatf("new entry %s granted before the reserved entry retired in %0d", fresh[i].describe(),
                              retire));
        expect_true(env, fresh[i].ret_cycle > head.ret_cycle, {"new entry retired before the reserved one: ",
                                                                fresh[i].describe()});
      end
      expect_true(env, waiting >= 2, $sformatf("scenario missed: %0d new entries requested before the reserved entry retired",
                                               waiting));
      figures.push_back($sformatf("%0d new entries requested and waited for the reserved entry", waiting));
    end
    foreach (fresh[i]) expect_survived(env, fresh[i], "new entry behind the reserved slot");
    expect_survived(env, extra, "sixteenth new entry");

    // A second decided entry waits at the head until the reserved slot is free
    begin
      avc_instr first = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, 64);
      avc_instr second = avc_instr::mem(FU_LOAD, MEM_STRIDED, EEW_32, 32);
      avc_instr user = avc_instr::arith(FU_ALU, EEW_32, 32);
      $display("cycle %0d: second decided entry behind the reserved slot", env.cycle);
      first.hold_requests = 1'b1;
      first.xlate_steps.push_back(avc_instr::xlate_range(0, 29, 4));
      first.xlate_steps.push_back(avc_instr::xlate_fault(30, CAUSE_LOAD_ACCESS, 64'h30, 1));
      second.hold_requests = 1'b1;
      second.xlate_steps.push_back(avc_instr::xlate_range(0, 4, 2));
      second.xlate_steps.push_back(avc_instr::xlate_fault(5, CAUSE_LOAD_PAGE, 64'h5, 1));
      void'(send(env, first));
      env.wait_dispatched(first);
      while (first.event_cycle < 0) env.wait_cycles(1);
      void'(send(env, second));
      void'(send(env, user));
      while (second.event_cycle < 0 && !second.squashed) env.wait_cycles(1);
      env.wait_cycles(20);
      expect_true(env, !first.retired && !second.retired, "an entry retired while the first still owes groups");
      first.hold_requests = 1'b0;
      env.wait_retired(first);
      env.wait_cycles(20);
      expect_true(env, !second.retired, "second decided entry retired with its groups held");
      second.hold_requests = 1'b0;
      env.wait_idle();
      expect_record(env, first, RET_TRAPPED, 30, 64, "first decided entry");
      expect_record(env, second, RET_TRAPPED, 5, 32, "second decided entry");
      expect_event(env, second, ANS_TRAP, 5, 32, CAUSE_LOAD_PAGE, 64'h5, "second decided entry");
      expect_true(env, second.event_cycle < first.ret_cycle,
                  $sformatf("second event in %0d, first record in %0d", second.event_cycle, first.ret_cycle));
      void'(expect_latency(env, second, report_cycle(second, 1'b1, 5), "trap while the reserved slot is held"));
      expect_squashed(env, user, second.event_cycle - 1, "entry behind the second trap");
    end
  endtask

  virtual function void final_check(avc_env env);
    print_figures(env);
  endfunction
endclass

// Trap latency behind answered arithmetic entries and with two reports in one cycle
class avc_dir_trap_behind_arith_test extends avc_dir_trap_base;
  `avc_register_test(avc_dir_trap_behind_arith_test, "dir_trap_behind_arith")

  virtual function void configure(avc_env env);
    trap_knobs(env);
  endfunction

  // Count held arithmetic entries, then M whose fault settles with a pair of reports
  task behind_run(avc_env env, int count);
    avc_instr run_q[$];
    avc_instr load = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_16, 64);
    avc_xlate_step step;
    string what;
    what = $sformatf("trap behind %0d answered arithmetic entries", count);
    $display("cycle %0d: %s", env.cycle, what);
    for (int i = 0; i < count; i++) begin
      avc_instr other = avc_instr::arith(op_class_e'(FU_MAC + i % 3), EEW_32, 16);
      other.hold_requests = 1'b1;
      run_q.push_back(other);
      void'(send(env, other));
    end
    load.xlate_steps.push_back(avc_instr::xlate_range(0, 11, count + 8));
    step = avc_instr::xlate_fault(12, CAUSE_LOAD_PAGE, 64'h12, 0);
    step.same_cycle = 1'b1;
    load.xlate_steps.push_back(step);
    void'(send(env, load));
    while (load.event_cycle < 0) env.wait_cycles(1);
    foreach (run_q[i]) begin
      expect_true(env, run_q[i].ans_cycle >= 0 && run_q[i].ans_cycle < report_cycle(load, 1'b1, 12),
                  $sformatf("scenario missed: %s answered in %0d", run_q[i].describe(), run_q[i].ans_cycle));
      run_q[i].hold_requests = 1'b0;
    end
    env.wait_idle();
    expect_event(env, load, ANS_TRAP, 12, 64, CAUSE_LOAD_PAGE, 64'h12, what);
    void'(expect_latency(env, load, report_cycle(load, 1'b1, 12), what));
    foreach (run_q[i]) expect_survived(env, run_q[i], what);
  endtask

  virtual task run(avc_env env);
    int counts[$];
    counts = '{0, 1, 4, 8, 14, 15};
    foreach (counts[i]) behind_run(env, counts[i]);

    // Older load cleared last by two reports in one cycle, M settled long before
    begin
      avc_instr older = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, 32);
      avc_instr load = avc_instr::mem(FU_LOAD, MEM_INDEXED, EEW_32, 24);
      avc_instr run_q[$];
      avc_xlate_step step;
      int trigger;
      string what = "trap after two reports clear the older load";
      $display("cycle %0d: %s", env.cycle, what);
      older.xlate_steps.push_back(avc_instr::xlate_range(16, 31, 30));
      step = avc_instr::xlate_range(0, 15, 0);
      step.same_cycle = 1'b1;
      older.xlate_steps.push_back(step);
      void'(send(env, older));
      for (int i = 0; i < 10; i++) begin
        avc_instr other = avc_instr::arith(FU_ALU, EEW_32, 8);
        run_q.push_back(other);
        void'(send(env, other));
      end
      load.xlate_steps.push_back(avc_instr::xlate_range(0, 3, 2));
      load.xlate_steps.push_back(avc_instr::xlate_fault(4, CAUSE_LOAD_ACCESS, 64'h4, 1));
      void'(send(env, load));
      env.wait_idle();
      trigger = report_cycle(older, 1'b0, 0);
      expect_true(env, report_cycle(load, 1'b1, 4) < trigger, {what, ": scenario missed, M settled late"});
      expect_event(env, load, ANS_TRAP, 4, 24, CAUSE_LOAD_ACCESS, 64'h4, what);
      void'(expect_latency(env, load, trigger, what));
    end

    // Fault settled by two clears in one cycle
    begin
      avc_instr load = avc_instr::mem(FU_LOAD, MEM_STRIDED, EEW_8, 100);
      avc_xlate_step step;
      string what = "trap settled by two clears in one cycle";
      $display("cycle %0d: %s", env.cycle, what);
      for (int i = 0; i < 6; i++) void'(send(env, avc_instr::arith(FU_MAC, EEW_8, 100)));
      load.xlate_steps.push_back(avc_instr::xlate_fault(20, CAUSE_LOAD_PAGE, 64'h20, 3));
      load.xlate_steps.push_back(avc_instr::xlate_range(0, 9, 5));
      step = avc_instr::xlate_range(10, 19, 0);
      step.same_cycle = 1'b1;
      load.xlate_steps.push_back(step);
      void'(send(env, load));
      env.wait_idle();
      expect_event(env, load, ANS_TRAP, 20, 100, CAUSE_LOAD_PAGE, 64'h20, what);
      void'(expect_latency(env, load, report_cycle(load, 1'b0, 10), what));
    end
  endtask

  virtual function void final_check(avc_env env);
    figures.push_back($sformatf("largest trap latency in the model: %0d", env.model.max_trap_latency));
    print_figures(env);
  endfunction
endclass

// Segment loads and stores with a fault inside a segment group
class avc_dir_segment_fault_test extends avc_dir_trap_base;
  `avc_register_test(avc_dir_segment_fault_test, "dir_segment_fault")

  virtual function void configure(avc_env env);
    trap_knobs(env);
  endfunction

  // Requests held until after the event, so every grant sees the stop
  task segment_case(avc_env env, op_class_e cls, eew_e eew, int nf, int vl, int fault, bit hold);
    avc_instr instr = avc_instr::mem(cls, MEM_UNIT, eew, vl, 0, nf);
    avc_instr user = avc_instr::arith(FU_ALU, eew, vl);
    logic [CAUSE_W-1:0] cause = cls == FU_STORE ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
    logic [TVAL_W-1:0] tval = 64'h0000_0100_0000_0000 | TVAL_W'(fault);
    int elems = elems_per_group(eew);
    string what;
    what = $sformatf("segment %s nf %0d eew %0d vl %0d, fault at segment %0d%s", cls.name(), nf, 8 << int'(eew),
                     vl, fault, hold ? ", requests after the event" : "");
    $display("cycle %0d: %s", env.cycle, what);
    instr.hold_requests = hold;
    if (fault > 0) instr.xlate_steps.push_back(avc_instr::xlate_range(0, fault - 1, hold ? 4 : 12));
    instr.xlate_steps.push_back(avc_instr::xlate_fault(fault, cause, tval, 1));
    if (fault + 1 < instr.evl) instr.xlate_steps.push_back(avc_instr::xlate_range(fault + 1, instr.evl - 1, 1));
    void'(send(env, instr));
    void'(send(env, user));
    if (hold) begin
      while (instr.event_cycle < 0) env.wait_cycles(1);
      env.wait_cycles(2);
      instr.hold_requests = 1'b0;
    end
    env.wait_idle();

    expect_event(env, instr, ANS_TRAP, fault, vl, cause, tval, what);
    expect_record(env, instr, RET_TRAPPED, fault, vl, what);
    expect_squashed(env, user, instr.event_cycle - 1, what);

    // Per-field stop: element group g of every field below the fault, limit f after the event
    foreach (grant_cycles[i]) begin
      int group;
      if (grant_tags[i] != instr.tag || grant_cycles[i] <= instr.disp_cycle || grant_cycles[i] >= instr.ret_cycle)
        continue;
      group = grant_groups[i];
      if (grant_cycles[i] >= instr.event_cycle) begin
        expect_true(env, group * elems < fault && grant_limits[i] == fault,
                    $sformatf("%s: element group %0d field %0d granted in %0d with limit %0d", what, group,
                              grant_fields[i], grant_cycles[i], grant_limits[i]));
      end else begin
        expect_true(env, grant_limits[i] == instr.evl,
                    $sformatf("%s: limit %0d before the event for element group %0d", what, grant_limits[i], group));
      end
    end
    if (hold) begin
      avc_dir_record r = probe.find(instr);
      for (int k = 0; k < MAX_GROUPS; k++) begin
        bit below = instr.group_mask[k] && (k / nf) * elems < fault;
        expect_true(env, r != null && (r.grant[k] != NEVER) == below,
                    $sformatf("%s: group %0d (element group %0d field %0d) granted %0b", what, k, k / nf, k % nf,
                              r != null && r.grant[k] != NEVER));
      end
    end

    // Store release stops at the fault
    if (cls == FU_STORE) begin
      int highest = max_release(instr);
      expect_true(env, highest <= fault && (fault == 0 || highest == fault),
                  $sformatf("%s: highest release limit %0d, fault at %0d", what, highest, fault));
    end
  endtask

  virtual task run(avc_env env);
    segment_case(env, FU_LOAD, EEW_32, 2, 24, 13, 1'b1);
    segment_case(env, FU_LOAD, EEW_64, 4, 8, 4, 1'b1);
    segment_case(env, FU_LOAD, EEW_8, 3, 64, 40, 1'b0);
    segment_case(env, FU_LOAD, EEW_16, 2, 20, 0, 1'b1);
    segment_case(env, FU_STORE, EEW_16, 2, 40, 20, 1'b1);
    segment_case(env, FU_STORE, EEW_32, 3, 16, 5, 1'b0);
    segment_case(env, FU_STORE, EEW_8, 8, 32, 31, 1'b1);
    segment_case(env, FU_STORE, EEW_64, 2, 12, 0, 1'b0);
  endtask

  virtual function void final_check(avc_env env);
    print_figures(env);
  endfunction
endclass

// No store element at or past the trap point is released
class avc_dir_store_trap_release_test extends avc_dir_trap_base;
  `avc_register_test(avc_dir_store_trap_release_test, "dir_store_trap_release")

  avc_instr trapped[$];
  int stops[$];
  avc_instr younger[$];

  virtual function void configure(avc_env env);
    trap_knobs(env);
  endfunction

  task store_case(avc_env env, eew_e eew, int vl, int vstart, int fault, bit above_first, bit with_neighbours);
    avc_instr store = avc_instr::mem(FU_STORE, MEM_UNIT, eew, vl, vstart);
    avc_instr older_store;
    avc_instr younger_store = avc_instr::mem(FU_STORE, MEM_STRIDED, eew, vl);
    logic [TVAL_W-1:0] tval = 64'h0000_0200_0000_0000 | TVAL_W'(fault);
    string what;
    what = $sformatf("store eew %0d vl %0d vstart %0d, fault at %0d%s", 8 << int'(eew), vl, vstart, fault,
                     above_first ? ", elements above it cleared first" : "");
    $display("cycle %0d: %s", env.cycle, what);
    if (above_first && fault + 1 < vl) store.xlate_steps.push_back(avc_instr::xlate_range(fault + 1, vl - 1, 3));
    if (fault > vstart) store.xlate_steps.push_back(avc_instr::xlate_range(vstart, fault - 1, 3));
    store.xlate_steps.push_back(avc_instr::xlate_fault(fault, CAUSE_STORE_ACCESS, tval, 4));
    if (!above_first && fault + 1 < vl) store.xlate_steps.push_back(avc_instr::xlate_range(fault + 1, vl - 1, 1));
    if (with_neighbours) begin
      older_store = avc_instr::mem(FU_STORE, MEM_UNIT, eew, vl);
      void'(send(env, older_store));
    end
    void'(send(env, store));
    if (with_neighbours) void'(send(env, younger_store));
    env.wait_idle();

    expect_event(env, store, ANS_TRAP, fault, vl, CAUSE_STORE_ACCESS, tval, what);
    expect_record(env, store, RET_TRAPPED, fault, vl, what);
    trapped.push_back(store);
    stops.push_back(fault);
    if (with_neighbours) begin
      expect_survived(env, older_store, what);
      expect_true(env, max_release(older_store) == vl, $sformatf("%s: older store released to %0d", what,
                                                             max_release(older_store)));
      expect_squashed(env, younger_store, store.event_cycle - 1, what);
      younger.push_back(younger_store);
    end
  endtask

  virtual task run(avc_env env);
    store_case(env, EEW_32, 64, 0, 30, 1'b0, 1'b1);
    store_case(env, EEW_8, 200, 0, 40, 1'b1, 1'b0);
    store_case(env, EEW_16, 50, 10, 10, 1'b1, 1'b1);
    store_case(env, EEW_64, 32, 0, 0, 1'b0, 1'b0);
    store_case(env, EEW_8, 256, 0, 255, 1'b0, 1'b1);
    store_case(env, EEW_32, 8, 3, 7, 1'b1, 1'b0);
  endtask

  // Checked over the whole run, every update of every trapped store
  virtual function void final_check(avc_env env);
    foreach (trapped[i]) begin
      avc_instr store = trapped[i];
      int highest = max_release(store);
      figures.push_back($sformatf("store trapped at %0d released up to %0d", stops[i], highest));
      expect_true(env, highest <= stops[i], $sformatf("store %s released to %0d past its trap point %0d",
                                                       store.describe(), highest, stops[i]));
      if (stops[i] > store.vstart)
        expect_true(env, highest == stops[i], $sformatf("store %s released only to %0d, trap point %0d",
                                                         store.describe(), highest, stops[i]));
    end
    foreach (younger[i])
      expect_true(env, max_release(younger[i]) < 0, {"killed younger store released: ", younger[i].describe()});
    print_figures(env);
  endfunction
endclass

// A kill inside an open drain window starts the window again
class avc_dir_drain_restart_test extends avc_dir_trap_base;
  `avc_register_test(avc_dir_drain_restart_test, "dir_drain_restart")

  bit flush_armed;

  virtual function void configure(avc_env env);
    trap_knobs(env);
    env.scalar.resolve_auto = 1'b0;
    env.knobs.junk_pct = 60;
  endfunction

  // o_disp_ready low from first to last, high in the cycle after
  function void expect_window(avc_env env, int first, int last, string what);
    int low_cycles;
    for (int c = first; c <= last; c++) if (ready_seen.exists(c) && !ready_seen[c]) low_cycles++;
    expect_true(env, low_cycles == last - first + 1 && ready_seen.exists(last + 1) && ready_seen[last + 1],
                $sformatf("%s: o_disp_ready low in %0d of cycles %0d to %0d, %0b in %0d", what, low_cycles, first,
                          last, ready_seen.exists(last + 1) && ready_seen[last + 1], last + 1));
    figures.push_back($sformatf("%s: dispatch held from %0d to %0d", what, first, last));
  endfunction

  function void resolve_all(avc_env env, avc_instr list[$]);
    env.scalar.resolve_to(list[$].stag);
    foreach (list[i]) list[i].hold_requests = 1'b0;
  endfunction

  // Two flushes, the second gap cycles after the first; the second kills nothing when empty_second
  task two_flushes(avc_env env, int gap, bit empty_second);
    avc_instr list[$];
    avc_instr late;
    int first;
    string what;
    what = $sformatf("second flush %0d cycles after the first%s", gap, empty_second ? ", killing nothing" : "");
    $display("cycle %0d: %s", env.cycle, what);
    for (int i = 0; i < 6; i++) begin
      avc_instr other = i % 2 ? avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, 16) : avc_instr::arith(FU_ALU, EEW_32, 16);
      other.hold_requests = 1'b1;
      list.push_back(other);
      void'(send(env, other));
    end
    env.wait_dispatched(list[$]);

    // Queue the waiting instruction early, so that its wake hint has its clocks running by the window end
    late = avc_instr::arith(FU_MAC, EEW_32, 8);
    env.scalar.pause_until = env.cycle + 8 + gap;
    void'(send(env, late));
    env.wait_cycles(8);
    first = env.cycle;
    env.scalar.flush(list[3].stag);
    env.wait_cycles(gap);
    env.scalar.flush(empty_second ? list[3].stag : list[1].stag);
    env.wait_dispatched(late);
    env.scalar.pause_until = 0;
    env.wait_cycles(2);
    list.push_back(late);
    resolve_all(env, list);
    env.wait_idle();

    expect_squashed(env, list[4], first, what);
    expect_squashed(env, list[5], first, what);
    if (empty_second) begin
      expect_window(env, first + 1, first + KILL_DRAIN, what);
      expect_true(env, kill_index(first + gap + 1) < 0, {what, ": kill broadcast for a flush that kills nothing"});
    end else begin
      expect_squashed(env, list[2], first + gap, what);
      expect_squashed(env, list[3], first + gap, what);
      expect_window(env, first + 1, first + gap + KILL_DRAIN, what);
    end
    expect_true(env, late.disp_cycle == ready_from(first + 1),
                $sformatf("%s: waiting instruction dispatched in %0d, first ready cycle %0d", what, late.disp_cycle,
                          ready_from(first + 1)));
  endtask

  // Trap kill, then a flush older than M in the cycle after the event
  task trap_then_flush(avc_env env);
    avc_instr branch = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_instr load = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, 32);
    avc_instr list[$];
    avc_instr late;
    int decision;
    string what = "flush older than M one cycle after its trap event";
    $display("cycle %0d: %s", env.cycle, what);
    load.xlate_steps.push_back(avc_instr::xlate_range(0, 5, 6));
    load.xlate_steps.push_back(avc_instr::xlate_fault(6, CAUSE_LOAD_PAGE, 64'h6, 1));
    void'(send(env, branch));
    void'(send(env, load));
    for (int i = 0; i < 3; i++) begin
      avc_instr other = avc_instr::arith(FU_MAC, EEW_32, 16);
      list.push_back(other);
      void'(send(env, other));
    end
    flush_tag = branch.stag;
    flush_armed = 1'b1;
    while (load.event_cycle < 0) env.wait_cycles(1);
    decision = load.event_cycle - 1;
    late = avc_instr::arith(FU_PERM, EEW_32, 8);
    void'(send(env, late));
    env.wait_dispatched(late);
    env.wait_cycles(2);
    list.push_front(branch);
    list.push_back(late);
    resolve_all(env, list);
    env.wait_idle();
    flush_at = -1;

    foreach (list[i]) if (i > 0 && i < 4) expect_squashed(env, list[i], decision, what);
    expect_squashed(env, load, decision + 2, what);
    expect_window(env, decision + 1, decision + 2 + KILL_DRAIN, what);
    expect_true(env, late.disp_cycle == decision + 3 + KILL_DRAIN,
                $sformatf("%s: waiting instruction dispatched in %0d", what, late.disp_cycle));
  endtask

  // The flush goes out one cycle after the event, chosen from observe
  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    if (out.ans_event_valid === 1'b1 && flush_armed) begin
      flush_at = env.cycle + 1;
      flush_armed = 1'b0;
    end
    super.observe(env, in, out);
  endfunction

  virtual task run(avc_env env);
    two_flushes(env, 2, 1'b0);
    two_flushes(env, 1, 1'b0);
    two_flushes(env, KILL_DRAIN, 1'b0);
    two_flushes(env, 2, 1'b1);
    trap_then_flush(env);
  endtask

  virtual function void final_check(avc_env env);
    print_figures(env);
  endfunction
endclass

// One illegal input for the protocol error test
class avc_dir_injection;
  string name;
  err_bit_e kind;
  int port_kind;
  vcu_tag_t tag;
  int group;
  int field;
  int lo;
  int hi;
  bit fault;
  scalar_tag_t stag;
  int cycle = -1;
endclass

// Protocol errors: sticky bits set, the inputs dropped, other entries unaffected
class avc_dir_protocol_errors_test extends avc_dir_trap_base;
  `avc_register_test(avc_dir_protocol_errors_test, "dir_protocol_errors")

  avc_dir_injection pending[$];
  avc_dir_injection done[$];
  avc_env env_ref;

  localparam int PORT_CPL = 0;
  localparam int PORT_REQ = 1;
  localparam int PORT_XLATE = 2;
  localparam int PORT_FLUSH = 3;

  virtual function void configure(avc_env env);
    trap_knobs(env);
    env.scalar.resolve_auto = 1'b0;
    env_ref = env;
  endfunction

  function void inject(string name, err_bit_e kind, int port_kind, vcu_tag_t tag, int group = 0, int field = 0,
                       int lo = 0, int hi = 0, bit fault = 1'b0);
    avc_dir_injection item = new();
    item.name = name;
    item.kind = kind;
    item.port_kind = port_kind;
    item.tag = tag;
    item.group = group;
    item.field = field;
    item.lo = lo;
    item.hi = hi;
    item.fault = fault;
    env_ref.model.expect_err_bits[kind] = 1'b1;
    pending.push_back(item);
  endfunction

  // A tag no entry holds and dispatch will not take next
  function vcu_tag_t free_tag(avc_env env);
    for (int t = NUM_ENTRIES - 1; t >= 0; t--)
      if (env.model.by_tag[t] == null && t != env.model.next_tag && t != (env.model.next_tag + 1) % NUM_ENTRIES)
        return vcu_tag_t'(t);
    $fatal(1, "no free tag for an injection");
  endfunction

  task wait_injected(avc_env env);
    while (pending.size() > 0) env.wait_cycles(1);
    env.wait_cycles(4);
  endtask

  // Put the next illegal input on a port the models leave idle in this cycle
  virtual function void drive(avc_env env, ref avc_in_t in);
    avc_dir_injection item;
    if (pending.size() == 0) return;
    item = pending[0];
    case (item.port_kind)
      PORT_CPL: begin
        int fu = -1;
        for (int f = NUM_FUS - 1; f >= 0; f--) if (in.cpl_valid[f] !== 1'b1 && fu < 0) fu = f;
        if (item.kind == ERR_DUP_COMPLETE || item.kind == ERR_GROUP_RANGE)
          fu = in.cpl_valid[int'(env.model.by_tag[item.tag].disp.op_class)] === 1'b1 ? -1 :
              int'(env.model.by_tag[item.tag].disp.op_class);
        if (fu < 0) return;
        in.cpl_valid[fu] = 1'b1;
        in.cpl[fu].tag = item.tag;
        in.cpl[fu].group = GROUP_W'(item.group);
        in.cpl[fu].field = FIELD_W'(item.field);
        in.cpl[fu].fflags = '1;
        in.cpl[fu].vxsat = 1'b1;
      end
      PORT_REQ: begin
        int fu = item.kind == ERR_GROUP_RANGE ? int'(env.model.by_tag[item.tag].disp.op_class) : FU_PERM;
        if (in.wr_req_valid[fu] === 1'b1) return;
        in.wr_req_valid[fu] = 1'b1;
        in.wr_req[fu].tag = item.tag;
        in.wr_req[fu].group = GROUP_W'(item.group);
        in.wr_req[fu].field = FIELD_W'(item.field);
      end
      PORT_XLATE: begin
        int port = in.xlate_valid[0] !== 1'b1 ? 0 : (in.xlate_valid[1] !== 1'b1 ? 1 : -1);
        if (port < 0) return;
        in.xlate_valid[port] = 1'b1;
        in.xlate[port].tag = item.tag;
        in.xlate[port].fault = item.fault;
        in.xlate[port].lo = ELEM_W'(item.lo);
        in.xlate[port].hi = ELEM_W'(item.hi);
        in.xlate[port].cause = item.fault ? CAUSE_LOAD_PAGE : '0;
        in.xlate[port].tval = 64'hdead;
      end
      default: begin
        if (in.flush_valid === 1'b1) return;
        in.flush_valid = 1'b1;
        in.flush_stag = item.stag;
      end
    endcase
    item.cycle = env.cycle;
    done.push_back(item);
    void'(pending.pop_front());
  endfunction

  virtual task run(avc_env env);
    avc_instr store = avc_instr::mem(FU_STORE, MEM_UNIT, EEW_32, 16);
    avc_instr load = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, 20, 4);
    avc_instr alu = avc_instr::arith(FU_ALU, EEW_32, 16);
    avc_instr perm = avc_instr::arith(FU_PERM, EEW_32, 8);
    avc_instr first = avc_instr::arith(FU_MAC, EEW_32, 8);
    avc_instr second = avc_instr::arith(FU_MAC, EEW_32, 8);
    avc_instr young = avc_instr::arith(FU_ALU, EEW_16, 16);
    avc_instr all[$];
    vcu_tag_t tag;

    // Silence the design's protocol assertions that these inputs fire on purpose
    $display("cycle %0d: protocol assertions off: u_completion a_report_free a_dup_complete a_group_range, u_write_grant a_request_not_free a_request_in_range, u_xlate_track a_xlate_not_free a_xlate_in_range, u_squash a_flush_not_resolved",
             env.cycle);
    $assertoff(0, tb.dut.u_completion.a_report_free);
    $assertoff(0, tb.dut.u_completion.a_dup_complete);
    $assertoff(0, tb.dut.u_completion.a_group_range);
    $assertoff(0, tb.dut.u_write_grant.a_request_not_free);
    $assertoff(0, tb.dut.u_write_grant.a_request_in_range);
    $assertoff(0, tb.dut.u_xlate_track.a_xlate_not_free);
    $assertoff(0, tb.dut.u_xlate_track.a_xlate_in_range);
    $assertoff(0, tb.dut.u_squash.a_flush_not_resolved);

    // Live entries that the errors must leave alone
    $display("cycle %0d: live entries for the error injections", env.cycle);
    first.hold_requests = 1'b1;
    second.hold_requests = 1'b1;
    alu.hold_requests = 1'b1;
    perm.hold_requests = 1'b1;
    load.xlate_hold = 1'b1;
    load.xlate_steps.push_back(avc_instr::xlate_range(11, 19, 0));
    load.xlate_steps.push_back(avc_instr::xlate_range(4, 10, 30));
    all = '{first, second, store, load, alu, perm, young};
    void'(send(env, first));
    void'(send(env, second));
    env.wait_dispatched(second);
    env.scalar.resolve_to(second.stag);
    for (int i = 2; i < all.size(); i++) void'(send(env, all[i]));
    env.wait_dispatched(young);
    while (probe.find(store).cpl[0] == NEVER) env.wait_cycles(1);
    env.wait_cycles(3);

    // Reports and requests for a free entry outside a drain window
    $display("cycle %0d: completion and request for a free entry", env.cycle);
    tag = free_tag(env);
    inject("completion for a free entry", ERR_REPORT_FREE, PORT_CPL, tag, 0, 0);
    inject("request for a free entry", ERR_REPORT_FREE, PORT_REQ, tag, 1, 0);
    wait_injected(env);

    // Second completion of a completed store group
    $display("cycle %0d: duplicate completion", env.cycle);
    inject("duplicate completion", ERR_DUP_COMPLETE, PORT_CPL, store.tag, 0, 0);
    wait_injected(env);

    // Translations outside [vstart, evl), for a free entry and for an arithmetic entry
    $display("cycle %0d: translations outside [4, 20), for a free and for an arithmetic entry", env.cycle);
    inject("clear straddling vstart", ERR_XLATE_RANGE, PORT_XLATE, load.tag, 0, 0, 2, 10);
    inject("clear past evl", ERR_XLATE_RANGE, PORT_XLATE, load.tag, 0, 0, 15, 25);
    inject("clear with hi below lo", ERR_XLATE_RANGE, PORT_XLATE, load.tag, 0, 0, 12, 8);
    inject("fault below vstart", ERR_XLATE_RANGE, PORT_XLATE, load.tag, 0, 0, 1, 0, 1'b1);
    inject("fault at evl", ERR_XLATE_RANGE, PORT_XLATE, load.tag, 0, 0, 20, 0, 1'b1);
    inject("clear for a free entry", ERR_XLATE_FREE, PORT_XLATE, free_tag(env), 0, 0, 0, 3);
    inject("fault for an arithmetic entry", ERR_XLATE_FREE, PORT_XLATE, alu.tag, 0, 0, 2, 0, 1'b1);
    wait_injected(env);

    // Request and completion for a group outside the entry
    $display("cycle %0d: group outside its entry", env.cycle);
    inject("request for group 3 of a one-group entry", ERR_GROUP_RANGE, PORT_REQ, perm.tag, 3, 0);
    inject("completion for group 5 of a one-group entry", ERR_GROUP_RANGE, PORT_CPL, perm.tag, 5, 0);
    wait_injected(env);

    // Flush that names a resolved entry is ignored whole
    $display("cycle %0d: flush behind a resolved entry", env.cycle);
    inject("flush naming a resolved entry", ERR_FLUSH_RESOLVED, PORT_FLUSH, '0);
    pending[$].stag = first.stag;
    wait_injected(env);
    env.wait_cycles(6);

    // Every entry goes on as if nothing happened
    $display("cycle %0d: release the live entries", env.cycle);
    load.xlate_hold = 1'b0;
    foreach (all[i]) all[i].hold_requests = 1'b0;
    env.scalar.resolve_to(young.stag);
    env.wait_idle();
    foreach (all[i]) expect_survived(env, all[i], "entry beside the protocol errors");
  endtask

  virtual function void final_check(avc_env env);
    foreach (done[i]) figures.push_back($sformatf("%s in cycle %0d, bit %0d", done[i].name, done[i].cycle,
                                                  done[i].kind));
    expect_true(env, pending.size() == 0, $sformatf("%0d injections never placed", pending.size()));
    expect_true(env, kill_cycles.size() == 0, $sformatf("%0d kill broadcasts", kill_cycles.size()));
    begin
      logic [ERR_W-1:0] want = '0;
      foreach (done[i]) want[done[i].kind] = 1'b1;
      expect_true(env, last_err === want, $sformatf("o_err_status %b at the end, expected %b", last_err, want));
      figures.push_back($sformatf("o_err_status %b at the end", last_err));
    end
    print_figures(env);
  endfunction
endclass

// One segment access shape for the segment range test
class avc_dir_segment_shape;
  op_class_e cls;
  mem_mode_e mode;
  eew_e eew;
  int nf;
  int vl;
  int vstart;

  function new(op_class_e cls, mem_mode_e mode, eew_e eew, int nf, int vl, int vstart = 0);
    this.cls = cls;
    this.mode = cls == FU_STORE && mode == MEM_FOF ? MEM_UNIT : mode;
    this.eew = eew;
    this.nf = nf;
    this.vl = vl;
    this.vstart = vstart;
  endfunction

  static function avc_dir_segment_shape make(op_class_e cls, mem_mode_e mode, eew_e eew, int nf, int vl,
                                             int vstart = 0);
    avc_dir_segment_shape shape = new(cls, mode, eew, nf, vl, vstart);
    return shape;
  endfunction

  function avc_instr build();
    avc_instr instr = avc_instr::mem(cls, mode, eew, vl, vstart, nf);
    if (mode == MEM_INDEXED) instr.idx_eew = EEW_64;
    return instr;
  endfunction
endclass

// Segment accesses past group 7: sticky bit, truncated groups, neighbours unaffected
class avc_dir_segment_range_test extends avc_dir_trap_base;
  `avc_register_test(avc_dir_segment_range_test, "dir_segment_range")

  avc_dir_segment_shape legal[$];
  avc_dir_segment_shape illegal[$];
  avc_instr flushed[$];

  // Bit 8 since the last reset
  int illegal_cycle = -1;
  int rise_cycle = -1;
  bit late_reported;
  bit drop_reported;
  bit other_reported;
  int illegal_dispatches;
  int legal_dispatches;
  int latency_max = -1;
  int latency_count;

  // Chaining outputs of the last cycle
  logic [NUM_ENTRIES-1:0] live_seen;
  logic [NUM_ENTRIES-1:0][MAX_GROUPS-1:0] groups_seen;

  virtual function void configure(avc_env env);
    trap_knobs(env);
    env.model.expect_err_bits[ERR_SEGMENT_RANGE] = 1'b1;
  endfunction

  // Last tracked group number g*nf + field, or -1 for an access that is not a segment or has no groups
  function int last_group(dispatch_t d);
    int elems;
    if (!is_memory_class(d.op_class) || d.nf_m1 == '0 || d.group_mode != GRP_RANGE) return -1;
    if (int'(d.vstart) >= int'(d.evl)) return -1;
    elems = elems_per_group(d.eew);
    return (int'(d.evl) - 1) / elems * (int'(d.nf_m1) + 1) + int'(d.nf_m1);
  endfunction

  function void add_shapes();
    for (int c = 0; c < 2; c++) begin
      op_class_e cls = c == 0 ? FU_LOAD : FU_STORE;

      // Largest legal shapes, each ending at group 7 or just below
      legal.push_back(avc_dir_segment_shape::make(cls, MEM_UNIT, EEW_32, 2, 32));
      legal.push_back(avc_dir_segment_shape::make(cls, MEM_UNIT, EEW_32, 4, 16));
      legal.push_back(avc_dir_segment_shape::make(cls, MEM_UNIT, EEW_32, 8, 8));
      legal.push_back(avc_dir_segment_shape::make(cls, MEM_STRIDED, EEW_16, 2, 64));
      legal.push_back(avc_dir_segment_shape::make(cls, MEM_INDEXED, EEW_64, 4, 8));
      legal.push_back(avc_dir_segment_shape::make(cls, MEM_FOF, EEW_8, 8, 32));
      legal.push_back(avc_dir_segment_shape::make(cls, MEM_UNIT, EEW_32, 3, 16));
      legal.push_back(avc_dir_segment_shape::make(cls, MEM_UNIT, EEW_32, 2, 32, 25));
      legal.push_back(avc_dir_segment_shape::make(cls, MEM_UNIT, EEW_32, 7, 3));

      // Shapes whose last tracked group is past 7
      illegal.push_back(avc_dir_segment_shape::make(cls, MEM_UNIT, EEW_32, 2, 33));
      illegal.push_back(avc_dir_segment_shape::make(cls, MEM_STRIDED, EEW_32, 3, 32));
      illegal.push_back(avc_dir_segment_shape::make(cls, MEM_UNIT, EEW_16, 8, 32));
      illegal.push_back(avc_dir_segment_shape::make(cls, MEM_INDEXED, EEW_32, 3, 17));
      illegal.push_back(avc_dir_segment_shape::make(cls, MEM_UNIT, EEW_8, 2, 256));
      illegal.push_back(avc_dir_segment_shape::make(cls, MEM_FOF, EEW_64, 4, 12, 5));
      illegal.push_back(avc_dir_segment_shape::make(cls, MEM_UNIT, EEW_32, 5, 9));
      illegal.push_back(avc_dir_segment_shape::make(cls, MEM_UNIT, EEW_32, 2, 40, 20));
    end
    foreach (legal[i])
      if (last_group(legal[i].build().payload()) > MAX_GROUPS - 1)
        $fatal(1, "legal segment shape %0d reaches past group %0d", i, MAX_GROUPS - 1);
    foreach (illegal[i])
      if (last_group(illegal[i].build().payload()) <= MAX_GROUPS - 1)
        $fatal(1, "illegal segment shape %0d stays within group %0d", i, MAX_GROUPS - 1);
  endfunction

  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    logic [ERR_W-1:0] others;
    super.observe(env, in, out);

    // Forget the sticky bit and the horizon in reset
    if (in.rst_n !== 1'b1) begin
      illegal_cycle = -1;
      rise_cycle = -1;
      late_reported = 1'b0;
      drop_reported = 1'b0;
      probe.horizon_valid = 1'b0;
      return;
    end
    live_seen = out.chain_live;
    groups_seen = out.chain_groups;

    // Predict the bit at the dispatch of an illegal segment access
    if (in.disp_valid === 1'b1 && out.disp_ready === 1'b1) begin
      int last = last_group(in.disp);
      if (last > MAX_GROUPS - 1) begin
        illegal_dispatches++;
        env.model.illegal(ERR_SEGMENT_RANGE, env.cycle,
                          $sformatf("segment access with last group %0d, tag %0d", last, out.disp_tag));
        if (illegal_cycle < 0) illegal_cycle = env.cycle;
      end else if (last >= 0) begin
        legal_dispatches++;
      end
    end

    // Check that no other bit rises, and bit 8 only within 3 cycles of an illegal dispatch
    others = out.err_status;
    others[ERR_SEGMENT_RANGE] = 1'b0;
    if (others !== '0 && !other_reported) begin
      other_reported = 1'b1;
      expect_true(env, 1'b0, $sformatf("o_err_status %b has a bit other than %0d", out.err_status,
                                       ERR_SEGMENT_RANGE));
    end
    if (out.err_status[ERR_SEGMENT_RANGE] === 1'b1 && rise_cycle < 0) begin
      rise_cycle = env.cycle;
      if (illegal_cycle < 0) begin
        expect_true(env, 1'b0, "ERR_SEGMENT_RANGE set with no illegal segment access since reset");
      end else begin
        latency_max = max2(latency_max, rise_cycle - illegal_cycle);
        latency_count++;
        expect_true(env, rise_cycle - illegal_cycle <= 3,
                    $sformatf("ERR_SEGMENT_RANGE set %0d cycles after the dispatch in cycle %0d",
                              rise_cycle - illegal_cycle, illegal_cycle));
      end
    end
    if (illegal_cycle >= 0 && rise_cycle < 0 && env.cycle > illegal_cycle + 3 && !late_reported) begin
      late_reported = 1'b1;
      expect_true(env, 1'b0, $sformatf("ERR_SEGMENT_RANGE still low in cycle %0d after the dispatch in cycle %0d",
                                       env.cycle, illegal_cycle));
    end
    if (rise_cycle >= 0 && out.err_status[ERR_SEGMENT_RANGE] !== 1'b1 && !drop_reported) begin
      drop_reported = 1'b1;
      expect_true(env, 1'b0, $sformatf("ERR_SEGMENT_RANGE fell in cycle %0d without a reset", env.cycle));
    end
  endfunction

  task reset_between(avc_env env);
    env.wait_idle();
    env.assert_reset(2);
    env.wait_cycles(1);
    while (env.reset_left > 0) env.wait_cycles(1);
  endtask

  // Legal accesses only: the bit must stay low
  task legal_block(avc_env env, int first, int count);
    avc_instr sent[$];
    for (int i = 0; i < count; i++) begin
      avc_instr instr = legal[(first + i) % legal.size()].build();
      sent.push_back(instr);
      void'(send(env, instr));
      if (i % 2 == 1) begin
        avc_instr arith = avc_instr::arith(FU_ALU, EEW_32, 16);
        sent.push_back(arith);
        void'(send(env, arith));
      end
    end
    env.wait_idle();
    expect_true(env, illegal_cycle < 0 && rise_cycle < 0,
                $sformatf("ERR_SEGMENT_RANGE %0b after %0d legal segment accesses", rise_cycle >= 0, count));
    foreach (sent[i]) expect_survived(env, sent[i], "legal access");
  endtask

  // Illegal access between legal ones, with a consumer chained to it
  task illegal_case(avc_env env, avc_dir_segment_shape shape, int index);
    avc_instr ahead = legal[index % legal.size()].build();
    avc_instr older = avc_instr::arith(FU_MAC, EEW_32, 8);
    avc_instr access = shape.build();
    avc_instr consumer = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_instr trailing = legal[(index + 3) % legal.size()].build();
    avc_instr younger = avc_instr::arith(FU_PERM, EEW_16, 16);
    avc_instr all[$];
    $display("cycle %0d: illegal segment %s", env.cycle, access.describe());
    access.hold_requests = 1'b1;
    void'(send(env, ahead));
    void'(send(env, older));
    void'(send(env, access));
    env.wait_dispatched(access);

    // Consumer sees only the tracked groups while the access holds its requests
    consumer.chain_to(access);
    void'(send(env, consumer));
    void'(send(env, trailing));
    void'(send(env, younger));
    env.wait_dispatched(consumer);
    env.wait_cycles(1);
    expect_true(env, live_seen[consumer.tag] === 1'b1 && groups_seen[consumer.tag] === ~access.group_mask,
                $sformatf("consumer of %s: o_chain_live %b o_chain_groups %b, expected 1 and %b", access.describe(),
                          live_seen[consumer.tag], groups_seen[consumer.tag], ~access.group_mask));
    env.wait_cycles(3);
    access.hold_requests = 1'b0;
    env.wait_idle();

    all = '{ahead, older, access, consumer, trailing, younger};
    foreach (all[i]) expect_survived(env, all[i], "segment range case");
    expect_true(env, rise_cycle >= 0, {"ERR_SEGMENT_RANGE never set for ", access.describe()});
    figures.push_back($sformatf("%s: bit %0d set %0d cycles after dispatch, retired %s", access.describe(),
                                ERR_SEGMENT_RANGE, rise_cycle >= 0 ? rise_cycle - illegal_cycle : -1,
                                access.retired ? access.ret.outcome.name() : "never"));
  endtask

  // Illegal access removed by a flush while unresolved
  task flushed_case(avc_env env, avc_dir_segment_shape shape);
    avc_instr point = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_instr access = shape.build();
    avc_instr behind = avc_instr::arith(FU_MAC, EEW_32, 16);
    avc_instr fresh = avc_instr::arith(FU_ALU, EEW_16, 32);
    avc_instr later = legal[1].build();
    int decision;
    $display("cycle %0d: illegal segment flushed while unresolved: %s", env.cycle, access.describe());
    void'(send(env, point));
    void'(send(env, access));
    void'(send(env, behind));
    env.scalar.branch(point.stag);
    env.wait_dispatched(behind);
    env.wait_cycles(4);
    env.scalar.flush(point.stag);
    env.wait_cycles(2);
    decision = env.scalar.flush_sent_cycle;
    flushed.push_back(access);
    flushed.push_back(behind);
    void'(send(env, fresh));
    void'(send(env, later));
    env.wait_idle();

    expect_squashed(env, access, decision, "flushed segment range case");
    expect_squashed(env, behind, decision, "flushed segment range case");
    expect_survived(env, point, "flushed segment range case");
    expect_survived(env, fresh, "flushed segment range case");
    expect_survived(env, later, "flushed segment range case");
    expect_true(env, rise_cycle >= 0, {"ERR_SEGMENT_RANGE never set for ", access.describe()});
  endtask

  virtual task run(avc_env env);
    add_shapes();

    // Silence the intake assertion that this input fires on purpose
    $display("cycle %0d: protocol assertions off: u_intake a_segment_range, a_groups_fit",
             env.cycle);
    $assertoff(0, tb.dut.u_intake.a_segment_range);
    $assertoff(0, tb.dut.u_intake.a_groups_fit);

    $display("cycle %0d: %0d legal segment shapes", env.cycle, legal.size());
    legal_block(env, 0, legal.size());

    illegal.shuffle();
    foreach (illegal[i]) begin
      reset_between(env);
      legal_block(env, 2 * i, 2);
      illegal_case(env, illegal[i], i);
    end

    for (int c = 0; c < 2; c++) begin
      op_class_e cls = c == 0 ? FU_LOAD : FU_STORE;
      avc_dir_segment_shape shape = avc_dir_segment_shape::make(cls, MEM_UNIT, EEW_8, 8, 64);
      reset_between(env);
      flushed_case(env, shape);
    end
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    foreach (probe.records[i]) begin
      bit removed = 1'b0;
      foreach (flushed[j]) if (flushed[j] == probe.records[i].instr) removed = 1'b1;
      if (removed) continue;
      check_retired(env, probe.records[i]);
      check_grant_latency(env, probe.records[i]);
    end
    expect_true(env, illegal_dispatches == illegal.size() + 2,
                $sformatf("%0d illegal segment dispatches, expected %0d", illegal_dispatches, illegal.size() + 2));
    figures.push_back($sformatf("%0d illegal and %0d legal segment dispatches, bit %0d rose %0d times, at most %0d cycles after dispatch",
                                illegal_dispatches, legal_dispatches, ERR_SEGMENT_RANGE, latency_count,
                                latency_max));
    print_figures(env);
  endfunction
endclass

// Base of the cases drawn from the commit protocol model counterexamples
class avc_dir_model_base extends avc_dir_trap_base;
  int request_cycles[$];
  int request_fus[$];
  write_req_t requests_seen[$];
  logic [ERR_W-1:0] err_seen = '0;

  virtual function void configure(avc_env env);
    trap_knobs(env);
    env.knobs.stag_gap_max = 1;
    env.knobs.stall_cycles = 1000;
  endfunction

  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    super.observe(env, in, out);
    if (in.rst_n !== 1'b1) return;
    err_seen |= out.err_status;
    for (int fu = 0; fu < NUM_FUS; fu++)
      if (in.wr_req_valid[fu] === 1'b1) begin
        request_cycles.push_back(env.cycle);
        request_fus.push_back(fu);
        requests_seen.push_back(in.wr_req[fu]);
      end
  endfunction

  // The instruction held its tag in this cycle
  function bit owned_at(avc_instr instr, int cycle);
    if (!instr.dispatched || cycle <= instr.disp_cycle) return 1'b0;
    if (instr.retired && cycle >= instr.ret_cycle) return 1'b0;
    if (instr.squashed && cycle > instr.kill_cycle) return 1'b0;
    return 1'b1;
  endfunction

  // Grants of tracked group k, as cycles and element limits
  function void grants_of(avc_instr instr, int k, ref int cycles[$], ref int limits[$]);
    foreach (grant_cycles[i])
      if (grant_tags[i] == instr.tag && owned_at(instr, grant_cycles[i]) &&
          grant_groups[i] * instr.nf + grant_fields[i] == k) begin
        cycles.push_back(grant_cycles[i]);
        limits.push_back(grant_limits[i]);
      end
  endfunction

  function int grant_total(avc_instr instr);
    int count;
    foreach (grant_cycles[i]) if (grant_tags[i] == instr.tag && owned_at(instr, grant_cycles[i])) count++;
    return count;
  endfunction

  // A request with the instruction's tag from its own FU in this cycle; any group when group < 0
  function bit requested(avc_instr instr, int cycle, int group = -1);
    foreach (request_cycles[i])
      if (request_cycles[i] == cycle && request_fus[i] == int'(instr.op_class) && requests_seen[i].tag == instr.tag &&
          (group < 0 || int'(requests_seen[i].group) == group))
        return 1'b1;
    return 1'b0;
  endfunction

  // First release update of the store with a limit at or above limit, or NEVER
  function int release_cycle(avc_instr instr, int limit);
    foreach (rel_cycles[i])
      if (rels_seen[i].tag == instr.tag && owned_at(instr, rel_cycles[i]) && int'(rels_seen[i].limit) >= limit)
        return rel_cycles[i];
    return NEVER;
  endfunction

  // Cycles of the first and the last translation report for the instruction
  function int first_report(avc_instr instr);
    foreach (xlate_cycles[i])
      if (xlates_seen[i].tag == instr.tag && owned_at(instr, xlate_cycles[i])) return xlate_cycles[i];
    return NEVER;
  endfunction

  function int last_report(avc_instr instr);
    int last = -NEVER;
    foreach (xlate_cycles[i])
      if (xlates_seen[i].tag == instr.tag && owned_at(instr, xlate_cycles[i])) last = xlate_cycles[i];
    return last;
  endfunction

  // Reports with the tag in cycles first to last, whoever holds it
  function int reports_between(vcu_tag_t tag, int first, int last);
    int count;
    foreach (xlate_cycles[i]) if (xlates_seen[i].tag == tag && xlate_cycles[i] >= first && xlate_cycles[i] <= last) count++;
    return count;
  endfunction

  task wait_resolved(avc_env env, avc_instr instr);
    avc_trap_entry e;
    env.wait_dispatched(instr);
    for (int i = 0; i < 200; i++) begin
      e = env.model.entry_of(int'(instr.tag));
      if (e == null || e.instr != instr || e.resolved_cycle < env.cycle) return;
      env.wait_cycles(1);
    end
    expect_true(env, 1'b0, {"never resolved: ", instr.describe()});
  endtask

  task wait_event(avc_env env, avc_instr instr, string what);
    for (int i = 0; i < 200 && instr.event_cycle < 0 && !instr.squashed; i++) env.wait_cycles(1);
    expect_true(env, instr.event_cycle >= 0, {what, ": no event for ", instr.describe()});
  endtask

  function void expect_no_errors(avc_env env, string what);
    expect_true(env, err_seen == '0, $sformatf("%s: o_err_status reached %b", what, err_seen));
  endfunction
endclass

// Load groups at the stop point: the group that holds f, and a fault at vstart inside a group
class avc_dir_model_stop_grant_test extends avc_dir_model_base;
  `avc_register_test(avc_dir_model_stop_grant_test, "dir_model_stop_grant")

  int partial_grants;
  int vstart_grants;

  // The FU asks for the group that holds f first when partial_first is set, else in group order
  task stop_case(avc_env env, mem_mode_e mode, eew_e eew, int vl, int vstart, int fault, bit paired,
                 bit partial_first);
    avc_instr load = avc_instr::mem(FU_LOAD, mode, eew, vl, vstart);
    avc_instr user = avc_instr::arith(FU_ALU, EEW_32, 8);
    logic [TVAL_W-1:0] tval = 64'h0000_0300_0000_0000 | TVAL_W'(fault);
    bit trim = mode == MEM_FOF && fault > 0;
    int elems = elems_per_group(eew);
    int partial = -1;
    int decision;
    string what;
    what = $sformatf("%s load eew %0d vl %0d vstart %0d, fault at %0d%s", mode.name(), 8 << int'(eew), vl, vstart,
                     fault, paired ? " beside the last clear" : "");
    $display("cycle %0d: %s", env.cycle, what);

    // Request order
    for (int k = 0; k < MAX_GROUPS; k++)
      if (load.group_mask[k] && k * elems < fault && min2((k + 1) * elems, load.evl) > fault) partial = k;
    if (partial >= 0 && partial_first) load.req_order.push_back(partial);
    for (int k = 0; k < MAX_GROUPS; k++)
      if (load.group_mask[k] && !(partial_first && k == partial)) load.req_order.push_back(k);

    load.xlate_manual = 1'b1;
    void'(send(env, load));
    void'(send(env, user));
    wait_resolved(env, load);
    env.wait_dispatched(user);
    env.wait_cycles(4);

    // Elements below the fault, then the fault
    if (fault > vstart) begin
      env.lsu.inject(load, avc_instr::xlate_range(vstart, fault - 1));
      if (!paired) env.wait_cycles(6);
    end
    env.lsu.inject(load, avc_instr::xlate_fault(fault, CAUSE_LOAD_PAGE, tval));
    wait_event(env, load, what);
    env.wait_idle();
    decision = load.event_cycle - 1;

    if (trim) begin
      expect_event(env, load, ANS_TRIM, 0, fault, '0, '0, what);
      expect_record(env, load, RET_TRIMMED, 0, fault, what);
    end else begin
      expect_event(env, load, ANS_TRAP, fault, vl, CAUSE_LOAD_PAGE, tval, what);
      expect_record(env, load, RET_TRAPPED, fault, vl, what);
    end
    expect_squashed(env, user, decision, what);

    // Each group below the stop granted once; the one that holds f after the event with limit f
    for (int k = 0; k < MAX_GROUPS; k++) begin
      int cycles[$];
      int limits[$];
      if (!load.group_mask[k]) continue;
      grants_of(load, k, cycles, limits);
      if (k * elems >= fault) begin
        expect_true(env, cycles.size() == 0,
                    $sformatf("%s: group %0d at or above the stop granted %0d times", what, k, cycles.size()));
        continue;
      end
      expect_true(env, cycles.size() == 1,
                  $sformatf("%s: group %0d below the stop granted %0d times", what, k, cycles.size()));
      if (cycles.size() == 0) continue;
      if (k == partial) begin
        partial_grants++;
        if (fault == vstart) vstart_grants++;
        expect_true(env, requested(load, decision, k),
                    $sformatf("%s: scenario missed, no request for group %0d in the decision cycle %0d", what, k,
                              decision));
        expect_true(env, cycles[0] >= load.event_cycle && limits[0] == fault,
                    $sformatf("%s: group %0d that holds f granted in %0d with limit %0d, event in %0d", what, k,
                              cycles[0], limits[0], load.event_cycle));
        figures.push_back($sformatf("%s: group %0d granted %0d cycles after the event with limit %0d", what, k,
                                    cycles[0] - load.event_cycle, limits[0]));
      end else begin
        int limit = cycles[0] >= load.event_cycle ? fault : load.evl;
        expect_true(env, limits[0] == limit,
                    $sformatf("%s: group %0d granted in %0d with limit %0d, expected %0d (event in %0d)", what, k,
                              cycles[0], limits[0], limit, load.event_cycle));
      end
    end
  endtask

  // Random shape with the fault anywhere in [vstart, evl)
  task random_case(avc_env env);
    mem_mode_e modes[4] = '{MEM_UNIT, MEM_STRIDED, MEM_INDEXED, MEM_FOF};
    eew_e eew = eew_e'(urange(0, 3));
    int elems = elems_per_group(eew);
    int vl = urange(2, min2(MAX_ELEMS, 3 * elems));
    int vstart = chance(50) ? 0 : urange(1, vl - 1);
    int fault = urange(vstart, vl - 1);
    stop_case(env, modes[urange(0, 3)], eew, vl, vstart, fault, chance(50), 1'b1);
  endtask

  virtual task run(avc_env env);
    stop_case(env, MEM_UNIT, EEW_32, 3, 0, 1, 1'b0, 1'b0);
    stop_case(env, MEM_UNIT, EEW_32, 3, 0, 1, 1'b1, 1'b0);
    stop_case(env, MEM_STRIDED, EEW_64, 7, 0, 5, 1'b0, 1'b0);
    stop_case(env, MEM_FOF, EEW_8, 5, 0, 3, 1'b0, 1'b0);
    stop_case(env, MEM_FOF, EEW_32, 3, 1, 1, 1'b0, 1'b0);
    stop_case(env, MEM_UNIT, EEW_32, 12, 3, 3, 1'b0, 1'b0);
    stop_case(env, MEM_INDEXED, EEW_16, 40, 20, 20, 1'b0, 1'b0);
    for (int i = 0; i < 4; i++) random_case(env);
  endtask

  virtual function void final_check(avc_env env);
    expect_true(env, partial_grants >= 7 && vstart_grants >= 3,
                $sformatf("%0d groups that hold f granted, %0d of them with the fault at vstart", partial_grants,
                          vstart_grants));
    print_figures(env);
  endfunction
endclass

// Tags after a trapped or trimmed M reused while the old horizon covered them
class avc_dir_model_horizon_pullback_test extends avc_dir_model_base;
  `avc_register_test(avc_dir_model_horizon_pullback_test, "dir_model_horizon_pullback")

  int latency[2] = '{-1, -1};
  int resolve_at = -1;
  scalar_tag_t resolve_tag;

  virtual function void configure(avc_env env);
    super.configure(env);
    env.scalar.resolve_auto = 1'b0;
  endfunction

  // Horizon in a chosen cycle, beside whatever the scalar core sends
  virtual function void drive(avc_env env, ref avc_in_t in);
    if (env.cycle != resolve_at) return;
    in.resolve_valid = 1'b1;
    in.resolve_stag = resolve_tag;
  endfunction

  // M, then two instructions that the event kills; the horizon covers them before the fault, or
  // moves past M in the decision cycle
  task scenario(avc_env env, bit trim, bit in_decision);
    avc_instr load = avc_instr::mem(FU_LOAD, trim ? MEM_FOF : MEM_UNIT, EEW_32, 16);
    avc_instr first = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_instr second = avc_instr::arith(FU_MAC, EEW_16, 16);
    avc_instr kept = avc_instr::arith(FU_ALU, eew_e'(urange(0, 3)), 8);
    avc_instr flushed = avc_instr::arith(FU_MAC, EEW_32, urange(1, 16));
    logic [TVAL_W-1:0] tval = 64'h0000_0600_0000_0000;
    int fault = trim ? urange(1, 7) : 0;
    int pullbacks;
    int fault_cycle;
    int flush_cycle;
    int resolve_cycle;
    int cycles[$];
    int limits[$];
    int waited;
    string what;
    what = $sformatf("%s with the horizon past M %s", trim ? "trim" : "trap",
                     in_decision ? "from the decision cycle" : "before the fault");
    $display("cycle %0d: %s", env.cycle, what);
    load.xlate_manual = 1'b1;
    void'(send(env, load));
    void'(send(env, first));
    void'(send(env, second));
    env.wait_dispatched(second);
    env.scalar.resolve_to(in_decision ? load.stag : second.stag);
    env.wait_cycles(3);
    pullbacks = env.model.horizon_pullbacks;

    // Fault, after the elements below it for a trim
    if (trim) begin
      env.lsu.inject(load, avc_instr::xlate_range(0, fault - 1));
      env.wait_cycles(3);
    end
    fault_cycle = env.cycle;
    env.lsu.inject(load, avc_instr::xlate_fault(fault, CAUSE_LOAD_PAGE, tval));
    if (in_decision) begin
      resolve_tag = second.stag;
      resolve_at = fault_cycle + latency[trim] - 1;
    end
    wait_event(env, load, what);
    if (load.event_cycle < 0) return;
    if (!in_decision) latency[trim] = load.event_cycle - fault_cycle;

    // New instructions take the tags after M; their FUs ask from dispatch on
    kept.stag = first.stag;
    kept.stag_fixed = 1'b1;
    flushed.stag = second.stag;
    flushed.stag_fixed = 1'b1;
    void'(send(env, kept));
    void'(send(env, flushed));
    env.wait_dispatched(flushed);
    env.wait_retired(load);
    env.wait_cycles(12);

    // Branch older than the second mispredicts
    flush_cycle = env.cycle;
    env.scalar.flush(kept.stag);
    env.wait_cycles(KILL_DRAIN + 2);
    resolve_cycle = env.cycle;
    env.scalar.resolve_to(kept.stag);
    env.wait_idle();
    resolve_at = -1;

    if (trim) begin
      expect_event(env, load, ANS_TRIM, 0, fault, '0, '0, what);
      expect_record(env, load, RET_TRIMMED, 0, fault, what);
    end else begin
      expect_event(env, load, ANS_TRAP, 0, 16, CAUSE_LOAD_PAGE, tval, what);
      expect_record(env, load, RET_TRAPPED, 0, 16, what);
    end
    expect_squashed(env, first, load.event_cycle - 1, what);
    expect_squashed(env, second, load.event_cycle - 1, what);
    if (in_decision)
      expect_true(env, load.event_cycle - fault_cycle == latency[trim],
                  $sformatf("%s: scenario missed, event %0d cycles after the fault, calibrated %0d", what,
                            load.event_cycle - fault_cycle, latency[trim]));
    expect_true(env, env.model.horizon_pullbacks > pullbacks,
                $sformatf("%s: scenario missed, the model saw no horizon past M at the decision", what));

    // Both new instructions asked while unresolved; the flush is legal and removes the second
    for (int c = flushed.disp_cycle + 1; c < flush_cycle; c++) if (requested(kept, c) && requested(flushed, c)) waited++;
    expect_true(env, waited >= 4,
                $sformatf("%s: scenario missed, both new instructions requested in only %0d cycles", what, waited));
    expect_true(env, !err_seen[ERR_FLUSH_RESOLVED], $sformatf("%s: ERR_FLUSH_RESOLVED for the flush of cycle %0d",
                                                              what, flush_cycle));
    expect_squashed(env, flushed, flush_cycle, what);
    expect_true(env, grant_total(flushed) == 0,
                $sformatf("%s: flushed instruction granted %0d times", what, grant_total(flushed)));

    // The kept instruction writes only after the new horizon covers it
    grants_of(kept, 0, cycles, limits);
    expect_true(env, cycles.size() == 1 && cycles[0] > resolve_cycle,
                $sformatf("%s: kept instruction granted %0d times, first in %0d, horizon presented in %0d", what,
                          cycles.size(), cycles.size() > 0 ? cycles[0] : -1, resolve_cycle));
    expect_survived(env, kept, what);
    expect_no_errors(env, what);
    figures.push_back($sformatf("%s: event %0d cycles after the fault, flush in %0d, kept instruction granted in %0d",
                                what, load.event_cycle - fault_cycle, flush_cycle,
                                cycles.size() > 0 ? cycles[0] : -1));
  endtask

  virtual task run(avc_env env);
    scenario(env, 1'b0, 1'b0);
    scenario(env, 1'b1, 1'b0);
    if (latency[0] < 0 || latency[1] < 0) begin
      expect_true(env, 1'b0, "no event latency measured");
      return;
    end
    scenario(env, 1'b0, 1'b1);
    scenario(env, 1'b1, 1'b1);
  endtask

  virtual function void final_check(avc_env env);
    print_figures(env);
  endfunction
endclass

// Report above the fault in the cycle of M's event, while M owes nothing and retires in that cycle
class avc_dir_model_report_above_fault_test extends avc_dir_model_base;
  `avc_register_test(avc_dir_model_report_above_fault_test, "dir_model_report_above_fault")

  int hits;

  // A negative latency runs the shape without the report and returns the event latency
  task above_case(avc_env env, op_class_e cls, eew_e eew, int vl, int vstart, bit two_ports, int latency,
                  output int measured);
    avc_instr instr = avc_instr::mem(cls, MEM_UNIT, eew, vl, vstart);
    logic [CAUSE_W-1:0] cause = cls == FU_STORE ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
    logic [TVAL_W-1:0] tval = 64'h0000_0700_0000_0000 | TVAL_W'(vstart);
    int fault = vstart;
    int fault_cycle;
    int above_cycle = -1;
    string what;
    what = $sformatf("%s eew %0d vl %0d vstart %0d, fault at %0d, %s", cls.name(), 8 << int'(eew), vl, vstart,
                     fault, latency < 0 ? "no report above it" :
                     $sformatf("report above it on %0d ports in the event cycle", two_ports ? 2 : 1));
    $display("cycle %0d: %s", env.cycle, what);
    measured = -1;

    // No group is granted before the fault, so M owes nothing once it is decided
    instr.xlate_manual = 1'b1;
    instr.hold_requests = 1'b1;
    void'(send(env, instr));
    wait_resolved(env, instr);
    env.wait_cycles(2);
    fault_cycle = env.cycle;
    env.lsu.inject(instr, avc_instr::xlate_fault(fault, cause, tval));
    if (latency >= 0) begin
      env.wait_cycles(latency);
      above_cycle = env.cycle;
      if (two_ports) begin
        int middle = (fault + instr.evl) / 2;
        env.lsu.inject(instr, avc_instr::xlate_range(fault + 1, middle));
        env.lsu.inject(instr, avc_instr::xlate_range(middle + 1, instr.evl - 1));
      end else begin
        env.lsu.inject(instr, avc_instr::xlate_range(fault + 1, instr.evl - 1));
      end
    end
    wait_event(env, instr, what);
    instr.hold_requests = 1'b0;
    env.wait_idle();
    if (instr.event_cycle < 0) return;
    measured = instr.event_cycle - fault_cycle;

    expect_event(env, instr, ANS_TRAP, fault, vl, cause, tval, what);
    expect_record(env, instr, RET_TRAPPED, fault, vl, what);
    expect_true(env, instr.ret_cycle == instr.event_cycle + 1,
                $sformatf("%s: scenario missed, record in %0d for the event of %0d", what, instr.ret_cycle,
                          instr.event_cycle));
    expect_true(env, grant_total(instr) == 0, $sformatf("%s: %0d groups granted", what, grant_total(instr)));
    expect_true(env, release_cycle(instr, 0) == NEVER, {what, ": release update for a store with nothing to release"});
    expect_true(env, reports_between(instr.tag, instr.event_cycle + 1, instr.event_cycle + 8) == 0,
                $sformatf("%s: report with tag %0d after the event", what, instr.tag));
    expect_no_errors(env, what);
    if (latency < 0) return;
    expect_true(env, above_cycle == instr.event_cycle,
                $sformatf("%s: scenario missed, report above the fault in %0d, event in %0d", what, above_cycle,
                          instr.event_cycle));
    if (above_cycle == instr.event_cycle) hits++;
  endtask

  virtual task run(avc_env env);
    int store_latency;
    int load_latency;
    int ignored;
    above_case(env, FU_STORE, EEW_32, 16, 0, 1'b0, -1, store_latency);
    above_case(env, FU_LOAD, EEW_16, 20, 0, 1'b0, -1, load_latency);
    if (store_latency < 0 || load_latency < 0) begin
      expect_true(env, 1'b0, "no event latency measured");
      return;
    end
    figures.push_back($sformatf("event %0d cycles after the fault report for a store, %0d for a load", store_latency,
                                load_latency));
    above_case(env, FU_STORE, EEW_32, 16, 0, 1'b0, store_latency, ignored);
    above_case(env, FU_STORE, EEW_8, 64, 0, 1'b1, store_latency, ignored);
    above_case(env, FU_STORE, EEW_32, 24, 8, 1'b0, store_latency, ignored);
    above_case(env, FU_LOAD, EEW_16, 20, 0, 1'b1, load_latency, ignored);
    above_case(env, FU_LOAD, EEW_64, 12, 4, 1'b0, load_latency, ignored);
    if (chance(50)) above_case(env, FU_STORE, eew_e'(urange(0, 3)), urange(3, 32), 0, chance(50), store_latency, ignored);
    else above_case(env, FU_LOAD, eew_e'(urange(0, 3)), urange(3, 32), 0, chance(50), load_latency, ignored);
  endtask

  virtual function void final_check(avc_env env);
    expect_true(env, hits == 6, $sformatf("report above the fault met the event in %0d of 6 cases", hits));
    print_figures(env);
  endfunction
endclass

// Release order of an older and a younger store whose clears meet
class avc_dir_model_store_order_test extends avc_dir_model_base;
  `avc_register_test(avc_dir_model_store_order_test, "dir_model_store_order")

  int checked;

  function avc_instr store(eew_e eew, int vl, int vstart = 0);
    avc_instr instr = avc_instr::mem(FU_STORE, chance(50) ? MEM_UNIT : MEM_STRIDED, eew, vl, vstart);
    instr.xlate_manual = 1'b1;
    return instr;
  endfunction

  function void clear(avc_env env, avc_instr instr, int lo, int hi);
    env.lsu.inject(instr, avc_instr::xlate_range(lo, hi));
  endfunction

  // Dispatch the stores, oldest first, and wait until all are resolved
  task start(avc_env env, string what, avc_instr stores[$]);
    $display("cycle %0d: %s", env.cycle, what);
    foreach (stores[i]) void'(send(env, stores[i]));
    wait_resolved(env, stores[$]);
    env.wait_cycles(2);
  endtask

  // Every store released whole, and each younger store only after the older one reached its evl
  task finish(avc_env env, string what, avc_instr stores[$]);
    env.wait_idle();
    foreach (stores[i]) begin
      expect_survived(env, stores[i], what);
      expect_true(env, release_cycle(stores[i], stores[i].evl) != NEVER,
                  $sformatf("%s: store %0d never released to its evl %0d", what, i, stores[i].evl));
      if (i == 0) continue;
      checked++;
      expect_true(env, first_report(stores[i]) <= last_report(stores[i - 1]),
                  $sformatf("%s: scenario missed, store %0d first cleared in %0d, store %0d last in %0d", what, i,
                            first_report(stores[i]), i - 1, last_report(stores[i - 1])));
      expect_true(env, release_cycle(stores[i], stores[i].vstart + 1) > release_cycle(stores[i - 1], stores[i - 1].evl),
                  $sformatf("%s: store %0d first released in %0d, older store %0d reached its evl in %0d", what, i,
                            release_cycle(stores[i], stores[i].vstart + 1), i - 1,
                            release_cycle(stores[i - 1], stores[i - 1].evl)));
      figures.push_back($sformatf("%s: older store at its evl in %0d, younger first released in %0d", what,
                                  release_cycle(stores[i - 1], stores[i - 1].evl),
                                  release_cycle(stores[i], stores[i].vstart + 1)));
    end
  endtask

  // A's element 1 with B's element 0, then A's elements 0 and 2 in the next cycle
  task split_case(avc_env env);
    avc_instr stores[$];
    string what = "A's middle element with B's first, then A's ends";
    stores = '{store(EEW_32, 3), store(EEW_32, 3)};
    start(env, what, stores);
    clear(env, stores[0], 1, 1);
    clear(env, stores[1], 0, 0);
    env.wait_cycles(1);
    clear(env, stores[0], 0, 0);
    clear(env, stores[0], 2, 2);
    env.wait_cycles(8);
    clear(env, stores[1], 1, 2);
    finish(env, what, stores);
  endtask

  // A whole in one report, B's first element on the other port
  task whole_case(avc_env env, eew_e eew, int vl);
    avc_instr stores[$];
    string what = $sformatf("A whole beside B's first element, eew %0d vl %0d", 8 << int'(eew), vl);
    stores = '{store(eew, vl), store(eew, vl)};
    start(env, what, stores);
    clear(env, stores[0], 0, vl - 1);
    clear(env, stores[1], 0, 0);
    env.wait_cycles(8);
    clear(env, stores[1], 1, vl - 1);
    finish(env, what, stores);
  endtask

  // B whole first, then A in three steps
  task steps_case(avc_env env);
    avc_instr stores[$];
    string what = "B whole before A, A cleared in three steps";
    stores = '{store(EEW_32, 24), store(EEW_32, 16)};
    start(env, what, stores);
    clear(env, stores[1], 0, 15);
    env.wait_cycles(2);
    clear(env, stores[0], 8, 23);
    env.wait_cycles(1);
    clear(env, stores[0], 0, 3);
    env.wait_cycles(1);
    clear(env, stores[0], 4, 7);
    finish(env, what, stores);
  endtask

  // A starting at vstart 5 and B cleared whole in the same cycle
  task vstart_case(avc_env env);
    avc_instr stores[$];
    string what = "A from vstart 5 and B whole in one cycle";
    stores = '{store(EEW_16, 12, 5), store(EEW_64, 4)};
    start(env, what, stores);
    clear(env, stores[0], 5, 11);
    clear(env, stores[1], 0, 3);
    finish(env, what, stores);
  endtask

  // Three stores cleared youngest first on consecutive cycles
  task chain_case(avc_env env);
    avc_instr stores[$];
    string what = "three stores cleared youngest first";
    stores = '{store(EEW_8, 40), store(EEW_32, 8), store(EEW_16, 20)};
    start(env, what, stores);
    clear(env, stores[2], 0, 19);
    env.wait_cycles(1);
    clear(env, stores[1], 0, 7);
    env.wait_cycles(1);
    clear(env, stores[0], 0, 19);
    clear(env, stores[0], 20, 39);
    finish(env, what, stores);
  endtask

  virtual task run(avc_env env);
    int order[$] = '{0, 1, 2, 3, 4, 5};
    order.shuffle();
    foreach (order[i])
      case (order[i])
        0: split_case(env);
        1: whole_case(env, EEW_32, 8);
        2: whole_case(env, eew_e'(urange(0, 3)), urange(2, 32));
        3: steps_case(env);
        4: vstart_case(env);
        default: chain_case(env);
      endcase
  endtask

  virtual function void final_check(avc_env env);
    expect_true(env, checked == 7, $sformatf("%0d store pairs checked, expected 7", checked));
    print_figures(env);
  endfunction
endclass

// Load FU request at the stop held in the event cycle and withdrawn from the next
class avc_dir_model_withdraw_test extends avc_dir_model_base;
  `avc_register_test(avc_dir_model_withdraw_test, "dir_model_withdraw")

  int hits;

  task withdraw_case(avc_env env, mem_mode_e mode, eew_e eew, int vl, int fault, int held_group, bit with_younger);
    avc_instr load = avc_instr::mem(FU_LOAD, mode, eew, vl);
    avc_instr user;
    logic [TVAL_W-1:0] tval = 64'h0000_0800_0000_0000 | TVAL_W'(fault);
    int elems = elems_per_group(eew);
    int event_cycle;
    string what;
    what = $sformatf("%s load eew %0d vl %0d, fault at %0d, request for group %0d held%s", mode.name(),
                     8 << int'(eew), vl, fault, held_group, with_younger ? ", younger entry killed" : "");
    $display("cycle %0d: %s", env.cycle, what);
    load.req_order.push_back(held_group);
    for (int k = 0; k < MAX_GROUPS; k++) if (load.group_mask[k] && k != held_group) load.req_order.push_back(k);
    load.xlate_manual = 1'b1;
    void'(send(env, load));
    if (with_younger) begin
      user = avc_instr::arith(FU_MAC, EEW_32, 8);
      void'(send(env, user));
      env.wait_dispatched(user);
    end
    wait_resolved(env, load);
    env.wait_cycles(3);
    if (fault > 0) begin
      env.lsu.inject(load, avc_instr::xlate_range(0, fault - 1));
      env.wait_cycles(6);
    end
    env.lsu.inject(load, avc_instr::xlate_fault(fault, CAUSE_LOAD_ACCESS, tval));
    wait_event(env, load, what);
    env.wait_idle();
    if (load.event_cycle < 0) return;
    event_cycle = load.event_cycle;

    expect_event(env, load, ANS_TRAP, fault, vl, CAUSE_LOAD_ACCESS, tval, what);
    expect_record(env, load, RET_TRAPPED, fault, vl, what);
    if (with_younger) expect_squashed(env, user, event_cycle - 1, what);
    if (fault == 0)
      expect_true(env, load.ret_cycle == event_cycle + 1,
                  $sformatf("%s: scenario missed, record in %0d for the event of %0d", what, load.ret_cycle,
                            event_cycle));

    // Held through the event cycle, never granted, gone from the next cycle
    expect_true(env, requested(load, event_cycle - 1, held_group) && requested(load, event_cycle, held_group),
                $sformatf("%s: scenario missed, group %0d not requested in cycles %0d and %0d", what, held_group,
                          event_cycle - 1, event_cycle));
    if (requested(load, event_cycle, held_group)) hits++;
    for (int c = event_cycle + 1; c <= event_cycle + KILL_DRAIN + 2; c++)
      expect_true(env, !requested(load, c, held_group),
                  $sformatf("%s: group %0d requested in %0d, after the event", what, held_group, c));
    for (int k = 0; k < MAX_GROUPS; k++) begin
      int cycles[$];
      int limits[$];
      if (!load.group_mask[k]) continue;
      grants_of(load, k, cycles, limits);
      if (k * elems >= fault)
        expect_true(env, cycles.size() == 0, $sformatf("%s: group %0d at or above the stop granted", what, k));
      else
        expect_true(env, cycles.size() == 1 && (cycles[0] < event_cycle || limits[0] == fault),
                    $sformatf("%s: group %0d below the stop granted %0d times, limit %0d", what, k, cycles.size(),
                              limits.size() > 0 ? limits[0] : -1));
    end
    expect_true(env, !err_seen[ERR_REPORT_FREE], {what, ": ERR_REPORT_FREE set"});
    expect_no_errors(env, what);
  endtask

  // Random shape with at least two groups and the fault at element 0
  task random_case(avc_env env);
    eew_e eew = eew_e'(urange(0, 3));
    int elems = elems_per_group(eew);
    int vl = urange(elems + 1, min2(MAX_ELEMS, 4 * elems));
    withdraw_case(env, chance(50) ? MEM_UNIT : MEM_STRIDED, eew, vl, 0, urange(0, (vl - 1) / elems), chance(50));
  endtask

  virtual task run(avc_env env);
    withdraw_case(env, MEM_UNIT, EEW_32, 16, 0, 0, 1'b0);
    withdraw_case(env, MEM_FOF, EEW_8, 40, 0, 1, 1'b0);
    withdraw_case(env, MEM_INDEXED, EEW_64, 4, 0, 0, 1'b1);
    withdraw_case(env, MEM_UNIT, EEW_32, 16, 8, 1, 1'b0);
    random_case(env);
  endtask

  virtual function void final_check(avc_env env);
    expect_true(env, hits == 5, $sformatf("request held in the event cycle in %0d of 5 cases", hits));
    figures.push_back($sformatf("request at the stop held in the event cycle in %0d cases", hits));
    print_figures(env);
  endfunction
endclass

// FU requests held across blocked cycles, withdrawn on purpose and given up to an older entry
class avc_dir_fu_hold_withdraw_test extends avc_dir_model_base;
  `avc_register_test(avc_dir_fu_hold_withdraw_test, "dir_fu_hold_withdraw")

  int latency = -1;
  int cases;

  // Load left untranslated, so that the arithmetic behind it is not write-enabled
  function avc_instr blocker(avc_env env);
    avc_instr load = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, elems_per_group(EEW_32));
    load.xlate_manual = 1'b1;
    void'(send(env, load));
    return load;
  endfunction

  // Arithmetic with its groups requested in group order
  function avc_instr user(avc_env env, op_class_e cls, int groups, bit hold = 1'b0);
    avc_instr instr = avc_instr::arith(cls, EEW_32, groups * elems_per_group(EEW_32));
    for (int k = 0; k < groups; k++) instr.req_order.push_back(k);
    instr.hold_requests = hold;
    void'(send(env, instr));
    return instr;
  endfunction

  // Clear the load with one report in the next cycle and return that cycle
  function int clear(avc_env env, avc_instr load);
    env.lsu.inject(load, avc_instr::xlate_range(0, load.evl - 1));
    return env.cycle;
  endfunction

  task wait_until(avc_env env, int cycle);
    while (env.cycle < cycle) env.wait_cycles(1);
  endtask

  // Take the FU's request back in the next cycle for this many cycles
  function void withdraw(avc_env env, avc_instr instr, int cycles);
    $display("cycle %0d: %s request withdrawn for %0d cycles", env.cycle, instr.op_class.name(), cycles);
    env.fu[int'(instr.op_class)].withdraw_for = cycles;
  endfunction

  function int first_request(avc_instr instr, int group, int from = 0);
    foreach (request_cycles[i])
      if (request_cycles[i] >= from && request_fus[i] == int'(instr.op_class) &&
          requests_seen[i].tag == instr.tag && int'(requests_seen[i].group) == group)
        return request_cycles[i];
    return NEVER;
  endfunction

  function bit held_through(avc_instr instr, int group, int first, int last);
    for (int c = first; c <= last; c++) if (!requested(instr, c, group)) return 1'b0;
    return first <= last;
  endfunction

  function bit absent(avc_instr instr, int group, int first, int last);
    for (int c = first; c <= last; c++) if (requested(instr, c, group)) return 1'b0;
    return 1'b1;
  endfunction

  // Grant cycle of group k, or NEVER unless it was granted exactly once
  function int grant_of(avc_env env, avc_instr instr, int k, string what);
    int cycles[$];
    int limits[$];
    grants_of(instr, k, cycles, limits);
    expect_true(env, cycles.size() == 1,
                $sformatf("%s: group %0d of tag %0d granted %0d times", what, k, instr.tag, cycles.size()));
    return cycles.size() == 1 ? cycles[0] : NEVER;
  endfunction

  function void expect_done(avc_env env, avc_instr instrs[$], string what);
    foreach (instrs[i]) expect_survived(env, instrs[i], what);
    expect_no_errors(env, what);
    cases++;
  endfunction

  // Held from the first request until the grant, which comes within two cycles of the clearing report
  task held_case(avc_env env, op_class_e cls);
    string what = $sformatf("%s request held behind a load", cls.name());
    avc_instr load;
    avc_instr instr;
    int cleared;
    int first;
    int grant;
    $display("cycle %0d: %s", env.cycle, what);
    load = blocker(env);
    instr = user(env, cls, 1);
    wait_resolved(env, instr);
    env.wait_cycles(12);
    cleared = clear(env, load);
    env.wait_idle();

    first = first_request(instr, 0);
    grant = grant_of(env, instr, 0, what);
    expect_true(env, first <= cleared - 10,
                $sformatf("%s: scenario missed, first request in %0d, clearing report in %0d", what, first, cleared));
    expect_true(env, grant > cleared && grant <= cleared + 2,
                $sformatf("%s: granted in %0d, clearing report in %0d", what, grant, cleared));
    expect_true(env, held_through(instr, 0, first, grant),
                $sformatf("%s: request dropped between %0d and its grant in %0d", what, first, grant));
    expect_done(env, '{load, instr}, what);
    if (grant != NEVER) latency = grant - cleared;
    figures.push_back($sformatf("%s: held %0d cycles, granted %0d cycles after the clearing report", what,
                                grant - first, latency));
  endtask

  // Withdrawn while blocked, with nothing or another group of the entry presented instead
  task blocked_case(avc_env env, op_class_e cls, int groups);
    string what = $sformatf("%s request withdrawn while blocked, %s", cls.name(),
                            groups == 1 ? "one group" : "two groups");
    avc_instr load;
    avc_instr instr;
    int at;
    int cleared;
    int grants[2];
    $display("cycle %0d: %s", env.cycle, what);
    load = blocker(env);
    instr = user(env, cls, groups);
    wait_resolved(env, instr);
    env.wait_cycles(4);
    at = env.cycle;
    withdraw(env, instr, 6);
    env.wait_cycles(10);
    cleared = clear(env, load);
    env.wait_idle();

    for (int k = 0; k < groups; k++) grants[k] = grant_of(env, instr, k, what);
    expect_true(env, requested(instr, at - 1, 0),
                $sformatf("%s: scenario missed, group 0 not requested in %0d", what, at - 1));
    expect_true(env, absent(instr, 0, at, at + 5),
                $sformatf("%s: group 0 requested in the withdrawn cycles %0d to %0d", what, at, at + 5));
    if (groups == 1) begin
      expect_true(env, absent(instr, -1, at, at + 5),
                  $sformatf("%s: a request presented in the withdrawn cycles %0d to %0d", what, at, at + 5));
      expect_true(env, held_through(instr, 0, at + 6, grants[0]),
                  $sformatf("%s: not presented again from %0d until the grant in %0d", what, at + 6, grants[0]));
    end else begin
      expect_true(env, held_through(instr, 1, at, grants[1]),
                  $sformatf("%s: group 1 not presented from %0d until its grant in %0d", what, at, grants[1]));
      expect_true(env, first_request(instr, 0, at) > grants[1] && grants[0] > grants[1],
                  $sformatf("%s: group 0 presented again in %0d and granted in %0d, group 1 granted in %0d", what,
                            first_request(instr, 0, at), grants[0], grants[1]));
    end
    for (int k = 0; k < groups; k++)
      expect_true(env, grants[k] > cleared && grants[k] != NEVER,
                  $sformatf("%s: group %0d granted in %0d, clearing report in %0d", what, k, grants[k], cleared));
    expect_done(env, '{load, instr}, what);
  endtask

  // Withdrawn in the cycle of its grant, which goes to the next group, and granted when presented again
  task grant_cycle_case(avc_env env, op_class_e cls);
    string what = $sformatf("%s request withdrawn in its grant cycle", cls.name());
    avc_instr load;
    avc_instr instr;
    int cleared;
    int due;
    int grants[2];
    $display("cycle %0d: %s", env.cycle, what);
    load = blocker(env);
    instr = user(env, cls, 2);
    wait_resolved(env, instr);
    env.wait_cycles(4);
    cleared = clear(env, load);
    due = cleared + latency;
    wait_until(env, due);
    withdraw(env, instr, 3);
    env.wait_idle();

    foreach (grants[k]) grants[k] = grant_of(env, instr, k, what);
    expect_true(env, held_through(instr, 0, cleared, due - 1),
                $sformatf("%s: scenario missed, group 0 not held from %0d to %0d", what, cleared, due - 1));
    expect_true(env, !requested(instr, due, 0) && grants[1] == due,
                $sformatf("%s: in %0d group 0 requested %0b, group 1 granted in %0d", what, due,
                          requested(instr, due, 0), grants[1]));
    expect_true(env, grants[0] == due + 3 && first_request(instr, 0, due) == due + 3,
                $sformatf("%s: group 0 presented again in %0d and granted in %0d, expected %0d", what,
                          first_request(instr, 0, due), grants[0], due + 3));
    expect_done(env, '{load, instr}, what);
  endtask

  // A held younger request gives way in the cycle an older entry's group is ready
  task age_case(avc_env env, op_class_e cls);
    string what = $sformatf("%s younger request gives way to an older entry", cls.name());
    avc_instr load;
    avc_instr older;
    avc_instr younger;
    int released;
    int cleared;
    int older_last;
    int younger_first;
    int grants[4];
    $display("cycle %0d: %s", env.cycle, what);
    load = blocker(env);
    older = user(env, cls, 2, 1'b1);
    younger = user(env, cls, 2);
    wait_resolved(env, younger);
    env.wait_cycles(4);
    released = env.cycle;
    older.hold_requests = 1'b0;
    env.wait_cycles(4);
    cleared = clear(env, load);
    env.wait_idle();

    for (int k = 0; k < 2; k++) begin
      grants[k] = grant_of(env, older, k, what);
      grants[2 + k] = grant_of(env, younger, k, what);
    end
    older_last = max2(grants[0], grants[1]);
    younger_first = min2(grants[2], grants[3]);
    expect_true(env, requested(younger, released - 1, 0) && !requested(older, released - 1),
                $sformatf("%s: scenario missed, younger not alone in front in %0d", what, released - 1));
    expect_true(env, requested(older, released, 0) && absent(younger, -1, released, older_last),
                $sformatf("%s: older presented %0b in %0d, younger presented before the older's last grant in %0d",
                          what, requested(older, released, 0), released, older_last));
    expect_true(env, grants[0] > cleared && grants[0] <= cleared + latency && older_last < younger_first,
                $sformatf("%s: older granted in %0d and %0d, younger from %0d, clearing report in %0d", what,
                          grants[0], grants[1], younger_first, cleared));
    expect_done(env, '{load, older, younger}, what);
  endtask

  virtual task run(avc_env env);
    held_case(env, FU_ALU);
    if (latency < 0) begin
      expect_true(env, 1'b0, "no grant latency measured for a held request");
      return;
    end
    held_case(env, FU_MAC);
    blocked_case(env, FU_MAC, 1);
    blocked_case(env, FU_PERM, 2);
    grant_cycle_case(env, FU_ALU);
    grant_cycle_case(env, FU_MAC);
    age_case(env, FU_ALU);
    age_case(env, FU_PERM);
  endtask

  virtual function void final_check(avc_env env);
    expect_true(env, cases == 8, $sformatf("%0d of 8 cases ran", cases));
    print_figures(env);
  endfunction
endclass
