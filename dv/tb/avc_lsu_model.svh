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

  function new(avc_knobs knobs);
    this.knobs = knobs;
  endfunction

  function bit idle();
    return jobs.size() == 0;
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
    job.directed = instr.xlate_steps.size() > 0;
    if (job.directed) job.steps = instr.xlate_steps;
    else plan_ranges(instr, job.steps);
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
    ports = knobs.lsu_fast ? XLATE_PORTS : 0;
    if (!knobs.lsu_fast)
      for (int p = 0; p < XLATE_PORTS; p++) if (chance(int'(knobs.lsu_port_pct))) ports++;
    if (ports == 0) return;

    // Earliest deadline first, so fast mode meets its window
    order = jobs;
    if (!knobs.lsu_fast && chance(50)) order.shuffle();
    used = 0;
    foreach (order[j]) begin
      avc_lsu_job job = order[j];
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
        if (job.steps.size() > 0) begin
          job.next_cycle = job.steps[0].same_cycle ? cycle : cycle + 1 + job.steps[0].gap;
          if (!job.steps[0].same_cycle && !job.directed && !knobs.lsu_fast && chance(50)) break;
        end
      end
      if (used >= ports) break;
    end
    for (int i = jobs.size() - 1; i >= 0; i--) if (jobs[i].steps.size() == 0) jobs.delete(i);
  endfunction

  function void reset();
    jobs.delete();
  endfunction
endclass
