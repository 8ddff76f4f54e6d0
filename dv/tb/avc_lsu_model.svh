// Load-store unit: translation reports for memory instructions

// Reports one memory instruction still owes
class avc_lsu_job;
  avc_instr instr;
  vcu_tag_t tag;
  avc_xlate_step steps[$];
  int next_cycle;
  int deadline;
  bit directed;
endclass

class avc_lsu_model;
  avc_knobs knobs;
  int cycle;
  avc_lsu_job jobs[$];
  int reports;

  // Faults, injected steps and the drain window
  avc_instr inject_instrs[$];
  avc_xlate_step inject_steps[$];
  int last_inject_cycle = -1;
  logic [NUM_ENTRIES-1:0] junk_tags;
  int window_end = -1;
  int junk_sent;
  int fault_plans;
  int fault_reports;

  function new(avc_knobs knobs);
    this.knobs = knobs;
  endfunction

  function bit idle();
    return jobs.size() == 0 && inject_steps.size() == 0;
  endfunction

  // Ranges of at most one page, split further by chance
  function void plan_ranges(avc_instr instr, ref avc_xlate_step steps[$]);
    int page;
    int offset;
    int lo;
    int hi;
    int piece;
    if (instr.vstart >= instr.evl) return;
    if (instr.mem_mode == MEM_INDEXED) begin
      page = 1;
    end else if (knobs.lsu_fast) begin
      page = 256;
    end else begin
      case (urange(0, 6))
        0: page = 1;
        1: page = 4;
        2: page = 16;
        3: page = 32;
        4: page = 64;
        default: page = 256;
      endcase
    end
    offset = urange(0, page - 1);
    lo = instr.vstart;
    while (lo < instr.evl) begin
      hi = min2(instr.evl - 1, ((lo + offset) / page + 1) * page - offset - 1);
      if (page > 1 && !knobs.lsu_fast && chance(int'(knobs.lsu_split_pct)))
        hi = lo + urange(0, hi - lo);
      steps.push_back(avc_instr::xlate_range(lo, hi, 0));
      lo = hi + 1;
    end

    // Order: in element order, reversed or shuffled
    if (!chance(int'(knobs.lsu_in_order_pct))) begin
      if (chance(30)) steps.reverse();
      else steps.shuffle();
    end
    foreach (steps[i])
      steps[i].gap = (knobs.lsu_fast || !chance(15)) ? 0 : urange(1, int'(knobs.lsu_delay_max) / 3 + 1);
    if (steps.size() > 0 && !knobs.lsu_fast) steps[0].gap = urange(0, int'(knobs.lsu_delay_max));
  endfunction

  function void accept(avc_instr instr, int cycle);
    avc_lsu_job job = new();
    job.instr = instr;
    job.tag = instr.tag;
    job.directed = instr.xlate_steps.size() > 0 || instr.xlate_manual;
    if (instr.xlate_manual) return;
    if (job.directed) job.steps = instr.xlate_steps;
    else if (!pick_fault(instr)) plan_ranges(instr, job.steps);
    else plan_faults(instr, job.steps);
    if (job.steps.size() == 0) return;
    job.next_cycle = cycle + 1 + job.steps[0].gap;
    job.deadline = cycle + 3;
    jobs.push_back(job);
  endfunction

  function void drive(ref avc_in_t in);
    int ports;
    int used;
    avc_lsu_job order[$];
    for (int p = 0; p < XLATE_PORTS; p++) begin
      in.xlate_valid[p] = 1'b0;
      in.xlate[p] = random_xlate_t();
    end
    used = drive_injected(in);
    ports = knobs.lsu_fast ? XLATE_PORTS : 0;
    if (!knobs.lsu_fast)
      for (int p = 0; p < XLATE_PORTS; p++) if (chance(int'(knobs.lsu_port_pct))) ports++;

    // Earliest deadline first, so fast mode meets its window
    order = jobs;
    if (!knobs.lsu_fast && chance(50)) order.shuffle();
    foreach (order[j]) begin
      avc_lsu_job job = order[j];
      if (job.instr.xlate_hold) continue;
      while (used < ports && job.steps.size() > 0 && job.next_cycle <= cycle) begin
        avc_xlate_step step = job.steps.pop_front();
        in.xlate_valid[used] = 1'b1;
        in.xlate[used].tag = job.tag;
        in.xlate[used].fault = step.fault;
        in.xlate[used].lo = ELEM_W'(step.lo);
        in.xlate[used].hi = ELEM_W'(step.hi);
        in.xlate[used].cause = step.cause;
        in.xlate[used].tval = step.tval;
        used++;
        reports++;
        if (step.fault) fault_reports++;
        if (job.steps.size() > 0) begin
          job.next_cycle = job.steps[0].same_cycle ? cycle : cycle + 1 + job.steps[0].gap;
          if (!job.steps[0].same_cycle && !job.directed && !knobs.lsu_fast && chance(50)) break;
        end
      end
      if (used >= ports) break;
    end
    for (int i = jobs.size() - 1; i >= 0; i--) if (jobs[i].steps.size() == 0) jobs.delete(i);
    drive_junk(in, used);
  endfunction

  function void reset();
    jobs.delete();
    inject_instrs.delete();
    inject_steps.delete();
    junk_tags = '0;
    window_end = -1;
  endfunction

  // Send a step for a dispatched instruction in the next driven cycle
  function void inject(avc_instr instr, avc_xlate_step step);
    inject_instrs.push_back(instr);
    inject_steps.push_back(step);
  endfunction

  function int drive_injected(ref avc_in_t in);
    int used = 0;
    while (used < XLATE_PORTS && inject_steps.size() > 0) begin
      avc_instr instr = inject_instrs.pop_front();
      avc_xlate_step step = inject_steps.pop_front();
      in.xlate_valid[used] = 1'b1;
      in.xlate[used].tag = instr.tag;
      in.xlate[used].fault = step.fault;
      in.xlate[used].lo = ELEM_W'(step.lo);
      in.xlate[used].hi = ELEM_W'(step.hi);
      in.xlate[used].cause = step.cause;
      in.xlate[used].tval = step.tval;
      if (step.fault) fault_reports++;
      used++;
      reports++;
      last_inject_cycle = cycle;
    end
    return used;
  endfunction

  // Decide whether a random instruction gets a fault plan
  function bit pick_fault(avc_instr instr);
    if (instr.vstart >= instr.evl) return 1'b0;
    if (instr.fault_elem < 0) begin
      if (!chance(knobs.fault_pct)) return 1'b0;
      instr.fault_elem = chance(knobs.fault_start_pct) ? instr.vstart : urange(instr.vstart, instr.evl - 1);
      if (instr.fault_elem < instr.evl - 1 && chance(knobs.fault_lower_late_pct))
        instr.fault_higher = urange(instr.fault_elem + 1, instr.evl - 1);
    end
    return instr.fault_elem >= instr.vstart && instr.fault_elem < instr.evl;
  endfunction

  // Cleared ranges of at most one page over [lo, hi], in element order
  function void plan_span(avc_instr instr, int lo, int hi, ref avc_xlate_step steps[$]);
    int page;
    int offset;
    int last;
    if (hi < lo) return;
    if (instr.mem_mode == MEM_INDEXED) page = 1;
    else if (knobs.lsu_fast) page = 256;
    else page = 1 << (2 * urange(0, 4));
    offset = urange(0, page - 1);
    while (lo <= hi) begin
      last = min2(hi, ((lo + offset) / page + 1) * page - offset - 1);
      if (page > 1 && !knobs.lsu_fast && chance(int'(knobs.lsu_split_pct))) last = lo + urange(0, last - lo);
      steps.push_back(avc_instr::xlate_range(lo, last, 0));
      lo = last + 1;
    end
  endfunction

  // Clears below the lowest fault, the fault, perhaps a higher fault before it, and perhaps the rest
  function void plan_faults(avc_instr instr, ref avc_xlate_step steps[$]);
    int low = instr.fault_elem;
    int high = instr.fault_higher > low && instr.fault_higher < instr.evl ? instr.fault_higher : -1;
    bit above = instr.fault_above >= 0 ? instr.fault_above != 0 : !chance(knobs.stop_above_pct);
    int low_at;
    int high_at;
    avc_xlate_step step;
    if (instr.fault_cause == '0) instr.fault_cause = random_cause(instr);
    if (instr.fault_tval == '0) instr.fault_tval = {$urandom(), $urandom()};
    fault_plans++;
    plan_span(instr, instr.vstart, low - 1, steps);
    if (above) begin
      if (high < 0) begin
        plan_span(instr, low + 1, instr.evl - 1, steps);
      end else begin
        plan_span(instr, low + 1, high - 1, steps);
        plan_span(instr, high + 1, instr.evl - 1, steps);
      end
    end
    steps.push_back(avc_instr::xlate_fault(low, instr.fault_cause, instr.fault_tval));
    if (high >= 0) steps.push_back(avc_instr::xlate_fault(high, random_cause(instr), {$urandom(), $urandom()}));
    if (!chance(int'(knobs.lsu_in_order_pct))) steps.shuffle();
    else steps.sort() with (item.lo);

    // The higher fault goes out first when there is one
    if (high >= 0) begin
      foreach (steps[i]) begin
        if (steps[i].fault && steps[i].lo == low) low_at = i;
        if (steps[i].fault && steps[i].lo == high) high_at = i;
      end
      if (high_at > low_at) begin
        step = steps[high_at];
        steps[high_at] = steps[low_at];
        steps[low_at] = step;
      end
    end
    foreach (steps[i])
      steps[i].gap = (knobs.lsu_fast || !chance(15)) ? 0 : urange(1, int'(knobs.lsu_delay_max) / 3 + 1);
    if (!knobs.lsu_fast) steps[0].gap = urange(0, int'(knobs.lsu_delay_max));
  endfunction

  function logic [CAUSE_W-1:0] random_cause(avc_instr instr);
    int pick = urange(0, 2);
    if (instr.op_class == FU_STORE)
      return pick == 0 ? CAUSE_STORE_PAGE : (pick == 1 ? CAUSE_STORE_ACCESS : CAUSE_STORE_MISALIGNED);
    return pick == 0 ? CAUSE_LOAD_PAGE : (pick == 1 ? CAUSE_LOAD_ACCESS : CAUSE_LOAD_MISALIGNED);
  endfunction

  // Stop reporting for killed tags on the broadcast and for a decided entry on its event
  function void squash(avc_out_t out);
    if (out.kill_valid === 1'b1) begin
      for (int i = jobs.size() - 1; i >= 0; i--) if (out.kill_mask[jobs[i].tag]) jobs.delete(i);
      for (int i = inject_instrs.size() - 1; i >= 0; i--)
        if (out.kill_mask[inject_instrs[i].tag]) begin
          inject_instrs.delete(i);
          inject_steps.delete(i);
        end
      if (cycle > window_end) junk_tags = '0;
      junk_tags |= out.kill_mask;
      window_end = cycle + KILL_DRAIN - 1;
    end
    if (out.ans_event_valid === 1'b1)
      for (int i = jobs.size() - 1; i >= 0; i--) if (jobs[i].tag == out.ans_event.tag) jobs.delete(i);

    // Nothing for the entry an interrupt accept names after the accept cycle
    if (out.irq_accept_valid === 1'b1 && !out.irq_accept.idle && !out.irq_accept.after) begin
      for (int i = jobs.size() - 1; i >= 0; i--) if (jobs[i].instr.stag == out.irq_accept.stag) jobs.delete(i);
      for (int i = inject_instrs.size() - 1; i >= 0; i--)
        if (inject_instrs[i].stag == out.irq_accept.stag) begin
          inject_instrs.delete(i);
          inject_steps.delete(i);
        end
    end
  endfunction

  // Translations for killed tags inside the drain window
  function void drive_junk(ref avc_in_t in, input int used);
    int tags[$];
    xlate_t junk;
    if (used >= XLATE_PORTS || cycle > window_end || junk_tags == '0 || !chance(knobs.junk_pct)) return;
    for (int t = 0; t < NUM_ENTRIES; t++) if (junk_tags[t]) tags.push_back(t);
    junk = random_xlate_t();
    junk.tag = vcu_tag_t'(tags[urange(0, tags.size() - 1)]);
    in.xlate_valid[used] = 1'b1;
    in.xlate[used] = junk;
    junk_sent++;
  endfunction
endclass
