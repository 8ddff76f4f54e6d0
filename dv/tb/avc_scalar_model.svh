// Scalar core: instruction stream, resolution horizon and settled queries

class avc_scalar_model;
  avc_knobs knobs;
  avc_scoreboard sb;
  int cycle;

  // Program order
  avc_instr stream[$];
  avc_instr inflight[$];
  scalar_tag_t next_stag;
  int generated;
  int last_resolve_time;

  // Dispatch port
  avc_instr current;
  int gap_left;
  int pause_until;
  bit force_dispatch;

  // Wake hints, sent again when the hinted instruction slips past the lead
  avc_instr hinted;
  int hint_sent = -NEVER;
  int hints_sent;

  // Resolution horizon
  bit resolve_auto = 1'b1;
  bit horizon_valid;
  scalar_tag_t horizon;
  bit manual_pending;
  scalar_tag_t manual_horizon;
  int lookahead = 2;

  // Settled queries: tags in program order, each presented once its producer is dispatched
  scalar_tag_t query_tags[$];
  avc_instr query_owner[$];
  bit query_on;
  int query_presented;
  int queries_done;

  // Branch points, flushes, refetch and resume
  bit refetch = 1'b1;
  bit resume = 1'b1;
  bit resume_wait;
  bit branch_valid;
  scalar_tag_t branch_tag;
  int branch_end;
  bit branch_taken;
  bit flush_pending;
  scalar_tag_t flush_pending_tag;
  int flush_sent_cycle = -NEVER;
  scalar_tag_t flush_sent_tag;
  int branches;
  int flushes;
  int refetched;
  int resumed;
  int resumed_past_vl;

  // Interrupt level, held until the accept and perhaps a little after it, or kept by a test; a new
  // request may be raised after one low cycle, because the block itself holds it back until progress
  bit irq_level;
  bit irq_keep;
  bit irq_busy_wait;
  int irq_next;
  int irq_linger;
  int irq_raises;
  int irq_drops;
  int irq_accepts;
  int irq_resumed;
  irq_accept_t irq_seen[$];
  int irq_seen_cycle[$];

  function new(avc_knobs knobs, avc_scoreboard sb);
    this.knobs = knobs;
    this.sb = sb;
    next_stag = scalar_tag_t'($urandom_range(127, 0));
  endfunction

  // Append an instruction in program order
  function void push(avc_instr instr);
    if (!instr.stag_fixed) begin
      instr.stag = next_stag;
      instr.stag_gap = urange(1, int'(knobs.stag_gap_max));
      if (instr.generated && chance(int'(knobs.query_pct))) begin
        instr.query_after = 1'b1;
        instr.stag_gap = max2(instr.stag_gap, 2);
      end
      next_stag = stag_add(next_stag, instr.stag_gap);
    end
    last_resolve_time = max2(last_resolve_time, cycle + urange(0, int'(knobs.resolve_delay_max)));
    instr.resolve_time = last_resolve_time;
    if (instr.query_after) begin
      query_tags.push_back(stag_add(instr.stag, 1));
      query_owner.push_back(instr);
    end
    stream.push_back(instr);
  endfunction

  // Present a horizon by hand in the next cycle
  function void resolve_to(scalar_tag_t stag);
    manual_pending = 1'b1;
    manual_horizon = stag;
  endfunction

  // Present a settled query by hand; it holds until settled
  function void query(scalar_tag_t stag);
    query_tags.push_front(stag);
    query_owner.push_front(null);
  endfunction

  function bit idle();
    return stream.size() == 0 && current == null && inflight.size() == 0 && query_tags.size() == 0;
  endfunction

  // Pick a short tail, a full group or anything up to VLMAX
  function int pick_vl(int vlmax);
    if (chance(int'(knobs.short_vl_pct))) begin
      if (chance(50)) return urange(0, min2(vlmax, 4));
      return max2(0, vlmax - urange(1, 3));
    end
    if (chance(40)) return vlmax;
    return urange(0, vlmax);
  endfunction

  // Mostly 0, sometimes inside the body, at evl or above it
  function int pick_vstart(int evl);
    if (!chance(int'(knobs.vstart_pct))) return 0;
    case (urange(0, 3))
      0, 1: return evl > 1 ? urange(1, evl - 1) : urange(0, 3);
      2: return min2(evl, 255);
      default: return min2(255, evl + urange(1, 20));
    endcase
  endfunction

  // Elements of an EMUL of 2 ** lmul at this EEW, at least one
  function int vlmax_of(eew_e eew, int lmul);
    int elems = elems_per_group(eew);
    if (lmul >= 0) return min2(MAX_ELEMS, elems << lmul);
    return max2(1, elems >> -lmul);
  endfunction

  function int pick_lmul(int highest);
    if (chance(int'(knobs.frac_lmul_pct))) return -urange(1, 3);
    return urange(0, highest);
  endfunction

  function avc_instr gen_arith(op_class_e cls);
    avc_instr instr = new();
    int kind;
    int sew;
    int lmul;
    instr.op_class = cls;
    sew = urange(0, 3);
    instr.eew = eew_e'(sew);
    instr.src_eew = instr.eew;
    instr.idx_eew = instr.eew;
    kind = urange(0, 99);

    // Reductions and compress on the permute unit
    if (cls == FU_PERM && kind < 30 && !knobs.no_stop_off) begin
      instr.group_mode = GRP_SINGLE;
      instr.no_stop = 1'b1;
      instr.flag_fp = chance(int'(knobs.flag_pct));
      instr.vl = pick_vl(vlmax_of(instr.eew, pick_lmul(3)));
      instr.update();
      return instr;
    end
    if (cls == FU_PERM && kind < 40 && !knobs.no_stop_off) begin
      instr.no_stop = 1'b1;
      instr.vl = pick_vl(vlmax_of(instr.eew, pick_lmul(3)));
      instr.update();
      return instr;
    end

    // Mask-producing compares
    if (cls != FU_PERM && kind < 12) begin
      instr.group_mode = GRP_SINGLE;
      instr.flag_fp = cls == FU_MAC && chance(int'(knobs.flag_pct));
      instr.vl = pick_vl(vlmax_of(instr.eew, pick_lmul(3)));
      instr.vstart = pick_vstart(instr.vl);
      instr.update();
      return instr;
    end

    // Scalar moves, vcpop.m and vfirst.m write their result whatever vl is
    if (cls == FU_ALU && kind < 20) begin
      instr.group_mode = GRP_SCALAR;
      instr.vl = urange(0, vlmax_of(instr.eew, pick_lmul(3)));
      instr.update();
      return instr;
    end

    // Whole-register moves
    if (cls == FU_ALU && kind < 26) begin
      instr.whole_regs = 1 << urange(0, 3);
      instr.vl = urange(0, MAX_ELEMS);
      instr.update();
      instr.vstart = pick_vstart(instr.evl);
      instr.update();
      return instr;
    end

    // viota.m
    if (cls == FU_ALU && kind < 29 && !knobs.no_stop_off) begin
      instr.no_stop = 1'b1;
      instr.vl = pick_vl(vlmax_of(instr.eew, pick_lmul(3)));
      instr.update();
      return instr;
    end

    // Widening: destination at 2 * SEW
    if (kind < 50 && sew < 3) begin
      lmul = pick_lmul(2);
      instr.vl = pick_vl(vlmax_of(instr.eew, lmul));
      instr.eew = eew_e'(sew + 1);
      instr.flag_fp = cls == FU_MAC && chance(int'(knobs.flag_pct));
      instr.flag_sat = cls == FU_ALU && chance(int'(knobs.flag_pct) / 2);
      instr.vstart = pick_vstart(instr.vl);
      instr.update();
      return instr;
    end

    // Narrowing: widest source at 2 * SEW
    if (kind < 65 && sew < 3) begin
      lmul = pick_lmul(2);
      instr.src_eew = eew_e'(sew + 1);
      instr.vl = pick_vl(vlmax_of(instr.eew, lmul));
      instr.flag_fp = cls == FU_MAC && chance(int'(knobs.flag_pct));
      instr.flag_sat = cls == FU_ALU && chance(int'(knobs.flag_pct));
      instr.vstart = pick_vstart(instr.vl);
      instr.update();
      return instr;
    end

    // Plain vector-vector or gather with an index EEW of its own
    lmul = pick_lmul(3);
    instr.vl = pick_vl(vlmax_of(instr.eew, lmul));
    if (cls == FU_PERM && chance(30)) instr.src_eew = eew_e'(urange(0, 3));
    instr.flag_fp = cls == FU_MAC && chance(int'(knobs.flag_pct));
    instr.flag_sat = cls == FU_ALU && chance(int'(knobs.flag_pct) / 2);
    instr.vstart = pick_vstart(instr.vl);
    instr.update();
    return instr;
  endfunction

  function avc_instr gen_mem(op_class_e cls);
    avc_instr instr = new();
    int pick;
    int nf;
    int lmul;
    int highest;
    instr.op_class = cls;
    instr.eew = eew_e'(urange(0, 3));
    instr.src_eew = instr.eew;
    instr.idx_eew = instr.eew;
    pick = urange(0, 99);
    if (pick < 35) instr.mem_mode = MEM_UNIT;
    else if (pick < 55) instr.mem_mode = MEM_STRIDED;
    else if (pick < 75) instr.mem_mode = MEM_INDEXED;
    else if (pick < 85) instr.mem_mode = cls == FU_LOAD ? MEM_FOF : MEM_UNIT;
    else if (pick < 93) instr.mem_mode = MEM_WHOLE;
    else instr.mem_mode = MEM_MASK;

    case (instr.mem_mode)
      MEM_WHOLE: begin
        instr.whole_regs = 1 << urange(0, 3);
        instr.vl = urange(0, MAX_ELEMS);
        instr.update();
        instr.vstart = pick_vstart(instr.evl);
      end
      MEM_MASK: begin
        instr.eew = EEW_8;
        instr.src_eew = EEW_8;
        instr.idx_eew = EEW_8;
        instr.vl = chance(int'(knobs.short_vl_pct)) ? urange(0, 12) : urange(0, MAX_ELEMS);
        instr.update();
        instr.vstart = pick_vstart(instr.evl);
      end
      default: begin
        if (instr.mem_mode == MEM_INDEXED) instr.idx_eew = eew_e'(urange(0, 3));

        // Segments keep nf * EMUL within 8 groups
        nf = 1;
        if (chance(int'(knobs.segment_pct))) nf = urange(2, 8);
        highest = nf <= 2 ? (nf == 1 ? 3 : 2) : (nf <= 4 ? 1 : 0);
        lmul = pick_lmul(highest);
        instr.nf_m1 = nf - 1;
        instr.vl = pick_vl(vlmax_of(instr.eew, lmul));
        instr.vstart = pick_vstart(instr.vl);
      end
    endcase
    instr.update();
    return instr;
  endfunction

  function avc_instr gen_random();
    int total = int'(knobs.weight_load + knobs.weight_store + knobs.weight_mac + knobs.weight_alu +
                     knobs.weight_perm);
    int pick = urange(0, total - 1);
    if (pick < int'(knobs.weight_load)) return gen_mem(FU_LOAD);
    pick -= int'(knobs.weight_load);
    if (pick < int'(knobs.weight_store)) return gen_mem(FU_STORE);
    pick -= int'(knobs.weight_store);
    if (pick < int'(knobs.weight_mac)) return gen_arith(FU_MAC);
    pick -= int'(knobs.weight_mac);
    if (pick < int'(knobs.weight_alu)) return gen_arith(FU_ALU);
    return gen_arith(FU_PERM);
  endfunction

  // Keep a few random instructions ahead of the dispatch port
  function void refill();
    while (knobs.random_traffic && generated < knobs.num_instrs && stream.size() < 3) begin
      avc_instr instr = gen_random();
      instr.generated = 1'b1;
      push(instr);
      generated++;
    end
  endfunction

  // Name a producer the scalar core still believes in flight
  function void pick_chain(avc_instr instr);
    int recent;
    if (!instr.generated || instr.chain_valid || inflight.size() == 0) return;
    if (!chance(int'(knobs.chain_pct))) return;
    recent = min2(inflight.size(), 4);
    instr.chain_valid = 1'b1;

    // The oldest is the likeliest to retire in the dispatch cycle
    if (chance(30)) instr.chain_tag = inflight[0].tag;
    else instr.chain_tag = inflight[inflight.size() - 1 - urange(0, recent - 1)].tag;
  endfunction

  // Youngest horizon allowed now, in program order
  function bit next_horizon(output scalar_tag_t tag);
    avc_instr order[$];
    int chosen = -1;
    order = inflight;
    if (current != null) order.push_back(current);
    for (int i = 0; i < stream.size() && i < lookahead; i++) order.push_back(stream[i]);
    foreach (order[i]) begin
      if (order[i].resolve_time > cycle) break;
      if (query_tags.size() > 0 && !stag_older(order[i].stag, query_tags[0])) break;
      if (branch_valid && !stag_older(order[i].stag, branch_tag)) break;
      if (i >= inflight.size() && !tag_room(order[i])) break;
      chosen = i;
    end
    if (chosen < 0) return 1'b0;
    tag = stag_add(order[chosen].stag, urange(0, order[chosen].stag_gap - 1));
    if (query_tags.size() > 0 && !stag_older(tag, query_tags[0])) tag = stag_add(query_tags[0], -1);
    if (branch_valid && !stag_older(tag, branch_tag)) tag = stag_add(branch_tag, -1);
    return !horizon_valid || stag_older(horizon, tag);
  endfunction

  // Every tag sent must stay within 64 of every tag in flight
  function void check_distance(scalar_tag_t tag, string what);
    foreach (inflight[i]) begin
      int distance = (int'(tag) - int'(inflight[i].stag) + 128) % 128;
      if (distance > 60 && distance < 68)
        sb.fail($sformatf("testbench %s tag %0d is %0d from the in-flight tag %0d", what, tag,
                          distance, inflight[i].stag));
    end
  endfunction

  function void drive(ref avc_in_t in);
    scalar_tag_t tag;
    refill();

    // Dispatch; a resumed copy may wait for the trapped record
    if (current == null && stream.size() > 0) begin
      if (stream[0].resume_after != null && !stream[0].resume_after.retired &&
          !stream[0].resume_after.squashed) begin
        if (gap_left > 0) gap_left--;
      end else if ((gap_left > 0 || cycle < pause_until) && !force_dispatch) begin
        if (gap_left > 0) gap_left--;
      end else begin
        current = stream.pop_front();
        pick_chain(current);
      end
    end
    force_dispatch = 1'b0;
    in.disp_valid = current != null && flush_sent_cycle != cycle - 1 && tag_room(current);
    in.disp = current != null ? current.payload() : random_dispatch_t();

    // Resolution horizon
    in.resolve_valid = 1'b0;
    in.resolve_stag = scalar_tag_t'($urandom());
    if (manual_pending) begin
      in.resolve_valid = 1'b1;
      in.resolve_stag = manual_horizon;
      manual_pending = 1'b0;
    end else if (resolve_auto && chance(int'(knobs.resolve_pct)) && next_horizon(tag)) begin
      in.resolve_valid = 1'b1;
      in.resolve_stag = tag;
    end
    if (in.resolve_valid) begin
      horizon_valid = 1'b1;
      horizon = in.resolve_stag;
      check_distance(horizon, "horizon");
    end
    if (in.disp_valid) check_distance(current.stag, "dispatch");
    drive_wake(in);

    // Settled query once its older instruction is dispatched
    query_on = query_tags.size() > 0 && (query_owner[0] == null || query_owner[0].dispatched);
    in.flagq_valid = query_on;
    in.flagq_stag = query_on ? query_tags[0] : scalar_tag_t'($urandom());
    if (!query_on) query_presented = 0;

    drive_flush(in);
    drive_irq(in);
  endfunction

  // Raise the level from the next driven cycle; it stays high until the accept
  function void raise_irq();
    if (!irq_level) irq_raises++;
    irq_level = 1'b1;
    irq_linger = 0;
  endfunction

  function void lower_irq();
    irq_level = 1'b0;
  endfunction

  // Random interrupts by the knobs; none of this draws a random number while they are off
  function void drive_irq(ref avc_in_t in);
    if (knobs.irq_pct > 0) begin
      if (irq_level && irq_linger > 0) begin
        irq_linger--;
        if (irq_linger == 0) irq_level = 1'b0;
      end else if (irq_level && knobs.irq_drop_pct > 0 && chance(knobs.irq_drop_pct)) begin
        irq_level = 1'b0;
        irq_drops++;
        irq_next = cycle + urange(knobs.irq_gap_min, knobs.irq_gap_max);
      end else if (!irq_level && cycle >= irq_next && chance(knobs.irq_pct)) begin
        if (!irq_busy_wait) irq_busy_wait = chance(knobs.irq_busy_pct);
        if (!irq_busy_wait || inflight.size() >= knobs.irq_busy_min) begin
          irq_busy_wait = 1'b0;
          raise_irq();
        end
      end
    end
    in.irq_pending = irq_level;
  endfunction

  // Take the interrupt at the accepted point: the point and older instructions stay, a stopped point
  // resumes at its vstart, and the killed ones are fetched again under the tags after the point
  function void take_interrupt(irq_accept_t accept);
    avc_instr point;
    avc_instr killed[$];
    avc_instr pending[$];
    avc_instr order[$];
    scalar_tag_t base;
    bit inclusive;
    int keep;
    irq_accepts++;
    irq_seen.push_back(accept);
    irq_seen_cycle.push_back(cycle);

    // Lower the level, or keep it a while so that the block must see it low before it arms again
    if (knobs.irq_pct > 0) begin
      irq_linger = knobs.irq_linger_max > 0 ? urange(0, knobs.irq_linger_max) : 0;
      if (irq_linger == 0) irq_level = 1'b0;
      irq_next = cycle + urange(knobs.irq_gap_min, knobs.irq_gap_max);
    end else if (!irq_keep) begin
      irq_level = 1'b0;
    end

    if (accept.idle) begin
      horizon_valid = 1'b0;
      return;
    end
    foreach (inflight[i])
      if (inflight[i].stag == accept.stag) point = inflight[i];
    if (point == null) begin
      sb.fail($sformatf("interrupt accept names stag %0d, which the scalar core has not in flight", accept.stag));
      return;
    end

    // A head that nothing wrote keeps its vstart; a stopped point has written below its stop
    inclusive = !accept.after && int'(accept.vstart) == point.vstart;

    // The block forgot its horizon, so the tags after the point can be given again. A point that has
    // written is resolved, and so is everything older, which keeps branch points off the survivors.
    horizon_valid = !inclusive;
    horizon = point.stag;
    foreach (inflight[i]) if (inflight[i] == point) keep = inclusive ? i : i + 1;
    while (inflight.size() > keep) killed.push_front(inflight.pop_back());
    base = inclusive ? point.stag : stag_add(point.stag, 1);
    if (inflight.size() > 0)
      base = younger(base, stag_add(inflight[inflight.size() - 1].stag, inflight[inflight.size() - 1].stag_gap));
    if (branch_valid && !stag_older(branch_tag, base)) branch_valid = 1'b0;

    if (current != null) pending.push_back(current);
    foreach (stream[i]) pending.push_back(stream[i]);
    current = null;
    stream.delete();
    for (int i = query_tags.size() - 1; i >= 0; i--) begin
      bit gone = query_owner[i] != null && !query_owner[i].dispatched;
      foreach (killed[j]) if (query_owner[i] == killed[j]) gone = 1'b1;
      if (gone) begin
        query_tags.delete(i);
        query_owner.delete(i);
      end
    end
    next_stag = base;

    // Resume the stopped point after the handler
    if (!accept.after && !inclusive && resume) begin
      avc_instr copy = point.clone();
      copy.vstart = int'(accept.vstart);
      copy.update();
      if (resume_wait || chance(knobs.resume_wait_pct)) copy.resume_after = point;
      point.refetch = copy;
      order.push_back(copy);
      irq_resumed++;
    end
    if (refetch)
      foreach (killed[i]) begin
        avc_instr copy = killed[i].clone();
        killed[i].refetch = copy;
        order.push_back(copy);
        refetched++;
      end
    foreach (pending[i]) begin
      if (pending[i].resume_after != null && pending[i].resume_after.squashed) continue;
      order.push_back(pending[i]);
    end
    foreach (order[i]) push(order[i]);
  endfunction

  // Hint the next instruction once it is due within the lead, as decode does
  function void drive_wake(ref avc_in_t in);
    avc_instr next;
    int due;
    if (knobs.wake_lead < 0 || stream.size() == 0) return;
    next = stream[0];
    if (current != null) due = 1;
    else due = max2(gap_left, pause_until - cycle);
    if (due > knobs.wake_lead) return;
    if (next == hinted && cycle + due - hint_sent <= knobs.wake_lead) return;
    in.wake_valid = 1'b1;
    in.wake.op_class = next.op_class;
    in.wake.lanes = avc_power_model::lanes_of(next.payload());
    hinted = next;
    hint_sent = cycle;
    hints_sent++;
  endfunction

  // Hold a dispatch whose tag would reach too far past the oldest in flight; a decided entry
  // waiting for its owed groups and the refetch behind it can otherwise spread the tags
  function bit tag_room(avc_instr instr);
    if (inflight.size() == 0) return 1'b1;
    return (int'(instr.stag) - int'(inflight[0].stag) + 128) % 128 + instr.stag_gap <= 44;
  endfunction

  // Present a flush in the next driven cycle
  function void flush(scalar_tag_t stag);
    flush_pending = 1'b1;
    flush_pending_tag = stag;
  endfunction

  // Hold the horizon older than a branch until it ends
  function void branch(scalar_tag_t stag);
    branch_valid = 1'b1;
    branch_tag = stag;
    branch_end = NEVER;
  endfunction

  function void branch_done();
    branch_valid = 1'b0;
  endfunction

  // Open a branch point behind the horizon, then end it with or without a flush
  function void drive_flush(ref avc_in_t in);
    if (branch_valid && cycle >= branch_end && !flush_pending) begin
      if (branch_taken) flush(branch_tag);
      branch_valid = 1'b0;
    end
    if (!branch_valid && !flush_pending && knobs.flush_pct > 0 && chance(knobs.flush_pct)) open_branch();
    if (!flush_pending) return;
    in.flush_valid = 1'b1;
    in.flush_stag = flush_pending_tag;
    flush_pending = 1'b0;
    flush_sent_cycle = cycle;
    flush_sent_tag = flush_pending_tag;
    branch_valid = 1'b0;
    flushes++;
  endfunction

  // End the open branch point with a flush in the cycle being driven
  function void take_branch(ref avc_in_t in);
    if (!branch_valid || flush_sent_cycle == cycle) return;
    flush(branch_tag);
    branch_valid = 1'b0;
    in.flush_valid = 1'b1;
    in.flush_stag = flush_pending_tag;
    flush_pending = 1'b0;
    flush_sent_cycle = cycle;
    flush_sent_tag = flush_pending_tag;
    flushes++;
  endfunction

  function void open_branch();
    avc_instr order[$];
    avc_instr open[$];
    avc_instr pick;
    order = inflight;
    if (current != null) order.push_back(current);
    for (int i = 0; i < stream.size() && i < 2; i++) order.push_back(stream[i]);
    foreach (order[i])
      if (!(horizon_valid && stag_covered(order[i].stag, horizon)) && (i < inflight.size() || tag_room(order[i])))
        open.push_back(order[i]);
    if (open.size() == 0) return;
    pick = open[urange(0, open.size() - 1)];
    branch_valid = 1'b1;
    branch_tag = stag_add(pick.stag, urange(0, pick.stag_gap - 1));
    branch_end = cycle + urange(1, knobs.branch_delay_max);
    branch_taken = chance(knobs.flush_taken_pct);
    branches++;
  endfunction

  // The later of two tags in age order
  function scalar_tag_t younger(scalar_tag_t a, scalar_tag_t b);
    return stag_older(a, b) ? b : a;
  endfunction

  // After a kill, an event or a flush: resume, refetch and give the unsent stream new tags
  function void squash(avc_in_t in, avc_out_t out);
    bit flushed = flush_sent_cycle == cycle - 1;
    bit killed_any = out.kill_valid === 1'b1 && out.kill_mask != '0;
    bit event_on = out.ans_event_valid === 1'b1;
    avc_instr killed[$];
    avc_instr pending[$];
    avc_instr order[$];
    avc_instr trapped;
    scalar_tag_t base;
    scalar_tag_t floor;
    bit have_base;
    if (out.irq_accept_valid === 1'b1) take_interrupt(out.irq_accept);
    if (!flushed && !killed_any && !event_on) return;

    // Killed instructions leave the in-flight list
    for (int i = 0; i < inflight.size(); i++)
      if (killed_any && out.kill_mask[inflight[i].tag]) begin
        killed.push_back(inflight[i]);
        inflight.delete(i);
        i--;
      end
    if (event_on)
      foreach (inflight[i])
        if (inflight[i].tag == out.ans_event.tag) trapped = inflight[i];

    // New tags start after the kill point, past every survivor and the horizon
    have_base = 1'b0;
    if (trapped != null) begin
      base = stag_add(trapped.stag, 1);
      have_base = 1'b1;
    end
    if (flushed && (!have_base || stag_older(flush_sent_tag, stag_add(base, -1)))) begin
      base = stag_add(flush_sent_tag, 1);
      have_base = 1'b1;
    end
    if (killed.size() > 0 && !have_base) begin
      base = killed[0].stag;
      have_base = 1'b1;
    end
    if (!have_base) return;
    floor = base;
    if (inflight.size() > 0)
      floor = younger(floor, stag_add(inflight[inflight.size() - 1].stag, inflight[inflight.size() - 1].stag_gap));
    if (horizon_valid) floor = younger(floor, stag_add(horizon, 1));
    if (branch_valid && !stag_older(branch_tag, base)) branch_valid = 1'b0;

    // Unsent instructions and their queries
    if (current != null) pending.push_back(current);
    foreach (stream[i]) pending.push_back(stream[i]);
    current = null;
    stream.delete();
    for (int i = query_tags.size() - 1; i >= 0; i--)
      if (query_owner[i] != null && (query_owner[i].squashed || !query_owner[i].dispatched)) begin
        query_tags.delete(i);
        query_owner.delete(i);
      end
    next_stag = floor;

    // Resume at the faulting element, as the handler return does
    if (trapped != null && resume && out.ans_event.kind == ANS_TRAP) begin
      avc_instr copy = trapped.clone();
      copy.vstart = int'(out.ans_event.vstart);
      if (chance(knobs.resume_past_vl_pct) && copy.mem_mode != MEM_WHOLE) begin
        copy.vl = copy.mem_mode == MEM_MASK ? urange(0, min2(MAX_ELEMS, 8 * copy.vstart)) : urange(0, copy.vstart);
        resumed_past_vl++;
      end
      copy.update();
      if (resume_wait || chance(knobs.resume_wait_pct)) copy.resume_after = trapped;
      trapped.refetch = copy;
      order.push_back(copy);
      resumed++;
    end

    // Refetch the killed ones, with the trimmed vl after a trim
    if (refetch)
      foreach (killed[i]) begin
        avc_instr copy = killed[i].clone();
        if (trapped != null && out.ans_event.kind == ANS_TRIM) begin
          copy.vl = min2(copy.vl, int'(out.ans_event.vl));
          copy.update();
        end
        killed[i].refetch = copy;
        order.push_back(copy);
        refetched++;
      end
    foreach (pending[i]) begin
      if (pending[i].resume_after != null && pending[i].resume_after.squashed) continue;
      order.push_back(pending[i]);
    end
    foreach (order[i]) push(order[i]);
  endfunction

  function void observe(avc_in_t in, avc_out_t out);
    // Dispatch accepted
    if (in.disp_valid && out.disp_ready === 1'b1 && current != null) begin
      inflight.push_back(current);
      current = null;
      gap_left = chance(int'(knobs.disp_gap_pct)) ? urange(1, int'(knobs.disp_gap_max)) : 0;
    end

    // Retired instructions leave the in-flight list
    if (out.ret_valid === 1'b1)
      foreach (inflight[i])
        if (inflight[i].tag == out.ret.tag) begin
          inflight.delete(i);
          break;
        end

    // Settled ends the query presented in the previous cycle
    if (query_on) begin
      if (query_presented > 0 && out.flagq_settled === 1'b1) begin
        void'(query_tags.pop_front());
        void'(query_owner.pop_front());
        queries_done++;
        query_presented = 0;
      end else begin
        query_presented++;
      end
    end
  endfunction

  // Reset: dispatched instructions are gone, the horizon is forgotten
  function void reset();
    inflight.delete();
    horizon_valid = 1'b0;
    manual_pending = 1'b0;
    branch_valid = 1'b0;
    flush_pending = 1'b0;
    for (int i = query_tags.size() - 1; i >= 0; i--)
      if (query_owner[i] == null || query_owner[i].dispatched) begin
        query_tags.delete(i);
        query_owner.delete(i);
      end
    query_on = 1'b0;
    query_presented = 0;

    // Drop the wait of a resumed copy, because the reset removed its stopped point unretired
    foreach (stream[i]) stream[i].resume_after = null;
  endfunction
endclass
