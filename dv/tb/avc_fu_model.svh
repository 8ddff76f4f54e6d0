// Functional unit: write requests and completion reports per group

// One group of one instruction on its way through the unit
class avc_fu_job;
  avc_instr instr;
  vcu_tag_t tag;
  int group;
  int field;
  int tracked;
  int ready_cycle;
  int cpl_cycle;
  int order;
endclass

class avc_fu_model;
  avc_knobs knobs;
  op_class_e unit;
  int cycle;

  avc_fu_job waiting[$];
  avc_fu_job writing[$];
  avc_fu_job request;
  int held;
  bit request_on;

  // Directed withdrawal at the next drive, the group then waits this many cycles
  int withdraw_for = -1;

  int busy_cycles;
  int stall_cycles;

  // Kill broadcasts and stop points
  logic [NUM_ENTRIES-1:0] junk_tags;
  int window_end = -1;
  int junk_sent;
  int dropped_jobs;

  function new(op_class_e unit, avc_knobs knobs);
    this.unit = unit;
    this.knobs = knobs;
  endfunction

  virtual function bit idle();
    return waiting.size() == 0 && writing.size() == 0 && request == null;
  endfunction

  // Queue every tracked group of a dispatched instruction of this unit
  virtual function void accept(avc_instr instr, int cycle);
    int order[$];
    int start;
    if (instr.req_order.size() > 0) begin
      order = instr.req_order;
    end else begin
      for (int k = 0; k < MAX_GROUPS; k++) if (instr.group_mask[k]) order.push_back(k);
      if (chance(20)) order.shuffle();
    end
    start = cycle + 1 + urange(0, int'(knobs.fu_wait_max));
    foreach (order[i]) begin
      avc_fu_job job = new();
      job.instr = instr;
      job.tag = instr.tag;
      job.tracked = order[i];
      job.group = order[i] / instr.nf;
      job.field = order[i] % instr.nf;
      job.ready_cycle = start + i + urange(0, int'(knobs.fu_wait_max) / 2);
      job.order = i;
      waiting.push_back(job);
    end
  endfunction

  // Held by the whole instruction, or from a position in its request order on
  function bit held_job(avc_fu_job job);
    return job.instr.hold_requests || job.order >= job.instr.hold_from;
  endfunction

  // Oldest ready job, or a random ready one of the oldest ready entry
  function avc_fu_job pick();
    int ready[$];
    foreach (waiting[i])
      if (waiting[i].ready_cycle <= cycle && !held_job(waiting[i])) ready.push_back(i);
    if (ready.size() == 0) return null;
    if (knobs.fu_age_order) begin
      int first = waiting[ready[0]].instr.seq;
      foreach (ready[i]) first = min2(first, waiting[ready[i]].instr.seq);
      ready = ready.find(position) with (waiting[position].instr.seq == first);
    end
    if (chance(int'(knobs.fu_oldest_pct))) begin
      int oldest = ready[0];
      foreach (ready[i])
        if (older_job(waiting[ready[i]], waiting[oldest])) oldest = ready[i];
      return take(oldest);
    end
    return take(ready[urange(0, ready.size() - 1)]);
  endfunction

  function bit older_job(avc_fu_job a, avc_fu_job b);
    return a.instr.seq < b.instr.seq || (a.instr.seq == b.instr.seq && a.order < b.order);
  endfunction

  function bit older_ready(avc_fu_job job);
    foreach (waiting[i])
      if (waiting[i].ready_cycle <= cycle && !held_job(waiting[i]) && waiting[i].instr.seq < job.instr.seq)
        return 1'b1;
    return 1'b0;
  endfunction

  function avc_fu_job take(int index);
    avc_fu_job job = waiting[index];
    waiting.delete(index);
    return job;
  endfunction

  // A completion may go once its turn in the directed order has come
  function bit cpl_allowed(avc_fu_job job);
    avc_instr instr = job.instr;
    if (instr.cpl_order.size() == 0) return 1'b1;
    return instr.cpl_order[0] == job.tracked;
  endfunction

  virtual function void drive(ref avc_in_t in);
    int fu = int'(unit);
    in.wr_req_valid[fu] = 1'b0;
    in.wr_req[fu] = random_write_req_t();
    in.cpl_valid[fu] = 1'b0;
    in.cpl[fu] = random_complete_t();

    // Give way to a ready group of an older entry, so a blocked request never stands in front of it
    if (request != null && knobs.fu_age_order && older_ready(request)) begin
      request.ready_cycle = cycle;
      waiting.push_back(request);
      request = null;
    end

    // Withdraw a request on a test's order, when it waits too long or by chance
    if (request != null && withdraw_for >= 0) begin
      request.ready_cycle = cycle + withdraw_for;
      waiting.push_back(request);
      request = null;
    end else if (request != null && (held >= int'(knobs.fu_hold_max) || chance(int'(knobs.fu_withdraw_pct)))) begin
      request.ready_cycle = cycle + urange(0, 3);
      waiting.push_back(request);
      request = null;
    end
    withdraw_for = -1;
    if (request == null) begin
      request = pick();
      held = 0;
    end
    request_on = request != null;
    if (request_on) begin
      in.wr_req_valid[fu] = 1'b1;
      in.wr_req[fu].tag = request.tag;
      in.wr_req[fu].group = GROUP_W'(request.group);
      in.wr_req[fu].field = FIELD_W'(request.field);
    end

    // Completion of the oldest due group
    foreach (writing[i]) begin
      avc_fu_job job = writing[i];
      logic [5:0] flags;
      if (job.cpl_cycle > cycle || !cpl_allowed(job)) continue;
      if (job.instr.cpl_order.size() > 0 && job.instr.cpl_flags.size() > 0) begin
        flags = job.instr.cpl_flags.pop_front();
      end else begin
        flags = '0;
        if (job.instr.flag_fp && chance(30)) flags[5:1] = 5'($urandom());
        if (job.instr.flag_sat && chance(30)) flags[0] = 1'b1;
      end
      in.cpl_valid[fu] = 1'b1;
      in.cpl[fu].tag = job.tag;
      in.cpl[fu].group = GROUP_W'(job.group);
      in.cpl[fu].field = FIELD_W'(job.field);
      in.cpl[fu].fflags = flags[5:1];
      in.cpl[fu].vxsat = flags[0];
      if (job.instr.cpl_order.size() > 0) void'(job.instr.cpl_order.pop_front());
      writing.delete(i);
      break;
    end
    drive_junk(in);
  endfunction

  virtual function void observe(avc_in_t in, avc_out_t out);
    int fu = int'(unit);
    if (request_on) begin
      busy_cycles++;
      if (out.wr_grant[fu] === 1'b1) begin
        request.cpl_cycle = cycle + 1 + max2(urange(0, int'(knobs.fu_cpl_delay_max)), request.instr.cpl_wait);
        writing.push_back(request);
        request = null;
      end else begin
        stall_cycles++;
        held++;
      end
    end else if (writing.size() > 0) begin
      busy_cycles++;
    end
  endfunction

  virtual function void reset();
    waiting.delete();
    writing.delete();
    request = null;
    request_on = 1'b0;
    junk_tags = '0;
    window_end = -1;
  endfunction

  // Drop the jobs of killed tags on the broadcast, and the groups at or above a stop on the event or the
  // interrupt accept
  virtual function void squash(avc_out_t out);
    if (out.kill_valid === 1'b1) begin
      logic [NUM_ENTRIES-1:0] mask = out.kill_mask;
      for (int i = waiting.size() - 1; i >= 0; i--)
        if (mask[waiting[i].tag]) begin
          waiting.delete(i);
          dropped_jobs++;
        end
      for (int i = writing.size() - 1; i >= 0; i--)
        if (mask[writing[i].tag]) begin
          writing.delete(i);
          dropped_jobs++;
        end
      if (request != null && mask[request.tag]) request = null;
      if (cycle > window_end) junk_tags = '0;
      junk_tags |= mask;
      window_end = cycle + KILL_DRAIN - 1;
    end
    if (out.ans_event_valid === 1'b1) begin
      int tag = int'(out.ans_event.tag);
      int stop = out.ans_event.kind == ANS_TRIM ? int'(out.ans_event.vl) : int'(out.ans_event.vstart);
      for (int i = waiting.size() - 1; i >= 0; i--)
        if (waiting[i].tag == tag && above_stop(waiting[i], stop)) begin
          forget_order(waiting[i]);
          waiting.delete(i);
          dropped_jobs++;
        end
      if (request != null && request.tag == tag && above_stop(request, stop)) begin
        forget_order(request);
        request = null;
      end
    end

    // The accept names its point by scalar tag. A point at the head that no entry has written is
    // killed whole, so treating its own vstart as the stop only drops requests a cycle early.
    if (out.irq_accept_valid === 1'b1 && !out.irq_accept.idle && !out.irq_accept.after) begin
      scalar_tag_t stag = out.irq_accept.stag;
      int stop = int'(out.irq_accept.vstart);
      for (int i = waiting.size() - 1; i >= 0; i--)
        if (waiting[i].instr.stag == stag && above_stop(waiting[i], stop)) begin
          forget_order(waiting[i]);
          waiting.delete(i);
          dropped_jobs++;
        end
      if (request != null && request.instr.stag == stag && above_stop(request, stop)) begin
        forget_order(request);
        request = null;
      end
    end
  endfunction

  function bit above_stop(avc_fu_job job, int stop);
    return job.group * elems_per_group(job.instr.eew) >= stop;
  endfunction

  // A directed completion order must not wait on a group that is never granted
  function void forget_order(avc_fu_job job);
    foreach (job.instr.cpl_order[i])
      if (job.instr.cpl_order[i] == job.tracked) begin
        job.instr.cpl_order.delete(i);
        break;
      end
  endfunction

  // Completions and requests for killed tags inside the drain window
  function void drive_junk(ref avc_in_t in);
    int fu = int'(unit);
    int tags[$];
    int tag;
    if (cycle > window_end || junk_tags == '0 || !chance(knobs.junk_pct)) return;
    for (int t = 0; t < NUM_ENTRIES; t++) if (junk_tags[t]) tags.push_back(t);
    tag = tags[urange(0, tags.size() - 1)];
    if (in.cpl_valid[fu] !== 1'b1 && chance(60)) begin
      in.cpl_valid[fu] = 1'b1;
      in.cpl[fu] = random_complete_t();
      in.cpl[fu].tag = vcu_tag_t'(tag);
      junk_sent++;
    end else if (in.wr_req_valid[fu] !== 1'b1) begin
      in.wr_req_valid[fu] = 1'b1;
      in.wr_req[fu] = random_write_req_t();
      in.wr_req[fu].tag = vcu_tag_t'(tag);
      junk_sent++;
    end
  endfunction
endclass
