// VCU side model

class mau_vcu_model;
  mau_knobs knobs;
  mau_scoreboard sb;
  mau_ref_model model;
  mau_tlb_model tlb;
  int cycle;

  // Table in program order and every memory instruction still of interest
  mau_op entries[$];
  mau_op pending[$];
  mau_op live[$];
  mau_op intake_order[$];
  mau_op all_ops[$];
  int next_tag;
  int drain_end = -1;
  int dispatched;
  int generated;

  // Sources
  mau_op instr_q[$];
  bit instr_presenting;
  mau_op beat_op[$];
  logic [VLEN-1:0] beat_data[$];
  bit beat_presenting;
  bit foreign_instr;
  bit foreign_beat;
  bit hold_instr;
  bit hold_beats;

  // Beat buffers as the operand unit's inputs show them
  mau_probe_t probe;
  mau_op record_op[NUM_RECORDS];
  mau_op intake_now;
  mau_op mask_kept[$];
  mau_op index_kept[$];
  int index_group[$];

  // Drain window as the MAU sees it on its kill input
  int window_end = -1;
  logic [NUM_ENTRIES-1:0] window_tags;

  // Notices for the next cycle
  bit kill_next;
  logic [NUM_ENTRIES-1:0] kill_mask_next;
  bit event_next;
  answer_t event_payload;
  bit irq_next;
  irq_accept_t irq_payload;
  bit rel_next;
  release_t rel_payload;
  bit ret_next;
  retire_t ret_payload;

  // Scheduled work
  mau_op decided;
  int decide_due = NEVER;
  mau_op irq_point;
  int irq_kill_due = NEVER;
  bit irq_kill_head;
  bit flush_request;
  mau_op flush_from;
  bit kill_on_reuse;
  bit last_retire_freed;
  vcu_tag_t last_retire_tag;

  // Counts
  int events;
  int traps;
  int trims;
  int flushes;
  int interrupts;
  int releases;
  int retirements;
  int kills;
  int killed_ops;
  int beats;
  int retire_kill_same_cycle;
  int killed_instr_presented;
  int killed_beat_presented;
  int early_held;
  int killed_beats_dropped;
  int kill_cycle_dropped;
  int kill_cycle_checked;
  int kill_cycle_unchecked;

  function new(mau_knobs knobs, mau_scoreboard sb, mau_ref_model model, mau_tlb_model tlb);
    this.knobs = knobs;
    this.sb = sb;
    this.model = model;
    this.tlb = tlb;
  endfunction

  function bit idle();
    return pending.size() == 0 && entries.size() == 0 && instr_q.size() == 0 && beat_op.size() == 0
        && !kill_next && decided == null && irq_point == null;
  endfunction

  // Queue an instruction for dispatch
  function void add(mau_op op);
    pending.push_back(op);
  endfunction

  virtual function void reset();
    foreach (all_ops[i])
      if (!all_ops[i].killed && (!all_ops[i].retired || all_ops[i].accesses_left(cycle) > 0))
        all_ops[i].abandoned = 1'b1;
    foreach (pending[i]) pending[i].abandoned = 1'b1;
    entries.delete();
    pending.delete();
    live.delete();
    intake_order.delete();
    instr_q.delete();
    beat_op.delete();
    beat_data.delete();
    foreach (record_op[r]) record_op[r] = null;
    mask_kept.delete();
    index_kept.delete();
    index_group.delete();
    instr_presenting = 1'b0;
    beat_presenting = 1'b0;
    next_tag = 0;
    drain_end = -1;
    window_end = -1;
    window_tags = '0;
    kill_next = 1'b0;
    event_next = 1'b0;
    irq_next = 1'b0;
    rel_next = 1'b0;
    ret_next = 1'b0;
    decided = null;
    decide_due = NEVER;
    irq_point = null;
    irq_kill_due = NEVER;
    flush_request = 1'b0;
    flush_from = null;
  endfunction

  // Find the instruction that owns a tag in cycle c, or a killed one in its drain window
  function mau_op owner(vcu_tag_t tag, int c, output bit window);
    window = 1'b0;
    foreach (live[i]) begin
      mau_op op = live[i];
      if (op.tag != tag || op.abandoned) continue;
      if (op.killed && c >= op.kill_cycle) begin
        if (c <= op.kill_cycle + KILL_DRAIN - 1) begin
          window = 1'b1;
          return op;
        end
        continue;
      end
      if (op.retired && c >= op.retire_cycle) continue;
      return op;
    end
    return null;
  endfunction

  // Drive this cycle's instruction, beat and notices
  function void drive(ref mau_in_t in);
    foreign_instr = 1'b0;
    foreign_beat = 1'b0;
    in.instr_valid = 1'b0;
    in.instr = random_mau_instr_t();
    in.opnd_valid = 1'b0;
    in.opnd = random_mau_operand_t();

    // Instruction source holds a presented instruction until it is taken
    if (instr_q.size() > 0 && cycle >= instr_q[0].present_cycle
        && (instr_presenting || !hold_instr && !chance(knobs.instr_gap_pct))) begin
      instr_presenting = 1'b1;
      in.instr_valid = 1'b1;
      in.instr = instr_q[0].payload();
    end
    // Operand source holds a presented beat too, and may present it before the instruction is taken
    if (beat_op.size() > 0 && beat_due(beat_op[0])
        && (beat_presenting || !hold_beats && !chance(knobs.opnd_gap_pct))) begin
      beat_presenting = 1'b1;
      if (beat_op[0].first_beat_cycle < 0) beat_op[0].first_beat_cycle = cycle;
      in.opnd_valid = 1'b1;
      in.opnd.tag = beat_op[0].tag;
      in.opnd.data = beat_data[0];
    end

    in.kill_valid = kill_next;
    in.kill_mask = kill_next ? kill_mask_next : NUM_ENTRIES'($urandom());
    in.ans_event_valid = event_next;
    in.ans_event = event_next ? event_payload : random_answer_t();
    in.irq_accept_valid = irq_next;
    in.irq_accept = irq_next ? irq_payload : random_irq_accept_t();
    in.rel_valid = rel_next;
    in.rel = rel_next ? rel_payload : random_release_t();
    in.ret_valid = ret_next;
    in.ret = ret_next ? ret_payload : random_retire_t();
  endfunction

  function bit beat_due(mau_op op);
    if (op.early_beats) return cycle >= op.present_cycle;
    return op.accepted && cycle > op.intake_cycle;
  endfunction

  // Oldest record that owes a beat, decided on the state at the start of the cycle
  // A record owes from the cycle after its transfer and still owes in the cycle of its kill broadcast.
  function mau_op oldest_owing();
    if (beat_op.size() == 0 || !beat_op[0].accepted || beat_op[0].dead_at(cycle - 1)) return null;
    return beat_op[0];
  endfunction

  function bit records_owe();
    return oldest_owing() != null;
  endfunction

  // Operand ready against the owing records
  function void check_opnd_ready(mau_in_t in, mau_out_t out);
    bit beat = in.opnd_valid === 1'b1;
    bit ready = out.opnd_ready === 1'b1;
    bit killed_tag;
    mau_op oldest = oldest_owing();
    mau_op own = beat && !foreign_beat && beat_op.size() > 0 ? beat_op[0] : null;

    // Track the window from the kill input
    if (cycle > window_end) window_tags = '0;
    if (in.kill_valid === 1'b1) begin
      window_tags |= in.kill_mask;
      window_end = cycle + KILL_DRAIN - 1;
    end
    killed_tag = beat && window_tags[in.opnd.tag];

    // Broadcast cycle of the oldest owing record
    if (oldest != null) begin
      if (oldest.killed && oldest.kill_cycle == cycle) check_kill_cycle_ready(beat, ready, killed_tag, oldest, in);
      return;
    end

    // No record owes, so ready is high exactly for a beat of a killed tag
    if (killed_tag) begin
      if (ready) killed_beats_dropped++;
      else sb.fail($sformatf("beat of tag %0d, killed in the drain window, held while no record owes a beat",
                             in.opnd.tag));
    end else if (beat) begin
      if (!ready) begin
        if (own != null && !own.accepted) begin
          early_held++;
          own.beat_held++;
        end
      end else begin
        sb.fail($sformatf("beat of tag %0d%s taken while no record owes a beat and no drain window names the tag",
                          in.opnd.tag, own == null ? "" :
                          $sformatf(" (%s, %s)", own.name(), own.accepted ? "taken in this cycle" : "not taken yet")));
      end
    end else if (ready) begin
      sb.fail("o_opnd_ready high with no beat presented while no record owes a beat");
    end
  endfunction

  // Ready follows the killed record's buffer and ignores the beat, which is of a killed tag
  function void check_kill_cycle_ready(bit beat, bit ready, bit killed_tag, mau_op oldest, mau_in_t in);
    bit full;
    string need;
    if (beat && ready) begin
      if (killed_tag) kill_cycle_dropped++;
      else if (!foreign_beat)
        sb.fail($sformatf("beat of tag %0d taken in the broadcast cycle of %s, which does not name it",
                          in.opnd.tag, oldest.name()));
    end

    // Count the cycle as unchecked on a bench that does not connect the operand unit's inputs
    if (probe.opnd_inputs !== 1'b1) begin
      kill_cycle_unchecked++;
      return;
    end

    full = needs_full_buffer(oldest, need);
    kill_cycle_checked++;
    if (ready == full)
      sb.fail($sformatf("o_opnd_ready %b in the broadcast cycle of %s, which %s, with %s", ready, oldest.name(),
                        need, beat ? $sformatf("a beat of tag %0d presented", in.opnd.tag) : "no beat presented"));
  endfunction

  // Whether the record's next beat needs a buffer that is full, with a note of why
  function bit needs_full_buffer(mau_op op, output string need);
    int held;
    if (op.beats_closed) begin
      need = "discards its beats";
      return 1'b0;
    end
    held = op.next_beat_mask() ? mask_kept.size() : index_kept.size();
    need = $sformatf("needs the %s buffer with %0d of %0d beats held", op.next_beat_mask() ? "mask" : "index",
                     held, BEAT_BUFFER_DEPTH);
    return held >= BEAT_BUFFER_DEPTH;
  endfunction

  // Beat buffers at the end of the cycle, from the port and the operand unit's inputs
  function void track_buffers(mau_op taken);
    mau_op closing[$];
    if (probe.opnd_inputs !== 1'b1) return;

    // Name the record of an instruction taken now
    if (probe.alloc === 1'b1) record_op[probe.alloc_rec] = intake_now;

    // Free the index beats of groups below the one the walk asks for
    if (probe.idx_req_valid === 1'b1 && record_op[probe.opnd_rec] != null) begin
      mau_op op = record_op[probe.opnd_rec];
      int group = int'(probe.idx_req_elem) / op.index_per_beat();
      for (int i = index_kept.size() - 1; i >= 0; i--)
        if (index_kept[i] == op && index_group[i] < group) begin
          index_kept.delete(i);
          index_group.delete(i);
        end
    end

    // Collect the records whose walk ends or that are killed or stopped now
    if (probe.walk_end === 1'b1 && record_op[probe.walk_end_rec] != null)
      closing.push_back(record_op[probe.walk_end_rec]);
    for (int r = 0; r < NUM_RECORDS; r++)
      if ((probe.rec_kill_now[r] === 1'b1 || probe.rec_stop_now[r] === 1'b1) && record_op[r] != null)
        closing.push_back(record_op[r]);

    // Keep a taken beat of a record that still uses its beats
    foreach (closing[k]) if (closing[k] == taken) taken = null;
    if (taken != null && taken.accepted && taken.intake_cycle < cycle && !taken.beats_closed) begin
      if (taken.next_beat_mask()) begin
        mask_kept.push_back(taken);
      end else begin
        index_kept.push_back(taken);
        index_group.push_back(taken.next_index_group());
      end
    end

    // Drop every beat of a record on its walk end, kill or stop
    foreach (closing[k]) begin
      closing[k].beats_closed = 1'b1;
      for (int i = mask_kept.size() - 1; i >= 0; i--) if (mask_kept[i] == closing[k]) mask_kept.delete(i);
      for (int i = index_kept.size() - 1; i >= 0; i--)
        if (index_kept[i] == closing[k]) begin
          index_kept.delete(i);
          index_group.delete(i);
        end
    end
  endfunction

  // Transfers of the cycle and the sources' view of the kill
  function void observe(mau_in_t in, mau_out_t out);
    mau_op taken;
    check_opnd_ready(in, out);
    intake_now = null;
    if (in.instr_valid === 1'b1 && out.instr_ready === 1'b1 && !foreign_instr) begin
      mau_op op = instr_q.pop_front();
      instr_presenting = 1'b0;
      op.accepted = !(op.killed && op.kill_cycle == cycle);
      op.intake_cycle = cycle;
      if (op.accepted) begin
        intake_order.push_back(op);
        intake_now = op;
      end
    end
    if (in.opnd_valid === 1'b1 && out.opnd_ready === 1'b1 && !foreign_beat) begin
      taken = beat_op.pop_front();
      void'(beat_data.pop_front());
      if (taken.first_beat_taken < 0) taken.first_beat_taken = cycle;
      taken.beats_left--;
      beat_presenting = 1'b0;
      beats++;
    end
    track_buffers(taken);
    if (taken != null) taken.beats_taken++;

    // Sources drop killed tags from the next cycle
    if (in.kill_valid === 1'b1) begin
      if (in.instr_valid && !foreign_instr && in.kill_mask[in.instr.tag]) killed_instr_presented++;
      if (in.opnd_valid && !foreign_beat && in.kill_mask[in.opnd.tag]) killed_beat_presented++;
      for (int i = instr_q.size() - 1; i >= 0; i--)
        if (in.kill_mask[instr_q[i].tag] && instr_q[i].killed) begin
          if (i == 0) instr_presenting = 1'b0;
          instr_q.delete(i);
        end
      for (int i = beat_op.size() - 1; i >= 0; i--)
        if (in.kill_mask[beat_op[i].tag] && beat_op[i].killed) begin
          if (i == 0) beat_presenting = 1'b0;
          beat_op[i].beats_left--;
          beat_op.delete(i);
          beat_data.delete(i);
        end
    end
  endfunction

  // Apply one checked report to the entry
  function void take_report(mau_op op, xlate_t x);
    if (x.fault) begin
      if (op.seen_fault < 0 || int'(x.lo) < op.seen_fault) begin
        op.seen_fault = int'(x.lo);
        op.seen_cause = x.cause;
        op.seen_tval = x.tval;
      end
    end else begin
      for (int e = int'(x.lo); e <= int'(x.hi); e++) op.cleared[e] = 1'b1;
    end
    while (op.frontier < op.evl && op.cleared[op.frontier]) op.frontier++;
  endfunction

  function bit is_cleared(mau_op op);
    return op.phantom || op.frontier >= op.evl;
  endfunction

  function bit settled(mau_op op);
    return !op.phantom && op.seen_fault >= 0 && op.frontier >= op.seen_fault;
  endfunction

  // Decisions of cycle c, sent in c + 1
  virtual function void plan();
    int next = cycle + 1;
    bit killing = 1'b0;
    kill_next = 1'b0;
    event_next = 1'b0;
    irq_next = 1'b0;
    rel_next = 1'b0;
    ret_next = 1'b0;
    last_retire_freed = 1'b0;

    resolve();
    answer();
    plan_retire(next);

    // Trap or trim event with its kill
    if (decided != null && next >= decide_due) begin
      mau_op m = decided;
      decided = null;
      decide_due = NEVER;
      send_event(m, next);
      killing = kill_younger(m, next, 1'b0);
    end

    // Kill of the interrupted point's younger entries, the cycle after the accept
    if (!killing && irq_point != null && next >= irq_kill_due) begin
      killing = kill_younger(irq_point, next, irq_kill_head);
      irq_point = null;
      irq_kill_due = NEVER;
    end

    // Scalar flush, directed or random
    if (!killing && irq_point == null) begin
      if (flush_request) begin
        flush_request = 1'b0;
        killing = flush_at(flush_from, next);
      end else if (knobs.flush_pm > 0 && $urandom_range(999, 0) < knobs.flush_pm) begin
        killing = random_flush(next);
      end
    end

    // Interrupt accept
    if (!killing && irq_point == null && decided == null && knobs.irq_pm > 0
        && $urandom_range(999, 0) < knobs.irq_pm)
      random_interrupt(next);

    if (!irq_next && !irq_point) plan_release(next);
    if (!killing && irq_point == null && next > drain_end) plan_dispatch(next);
  endfunction

  function void resolve();
    foreach (entries[i]) begin
      if (entries[i].resolved) continue;
      if (cycle < entries[i].disp_cycle + entries[i].seed % (knobs.resolve_delay_max + 1)) break;
      entries[i].resolved = 1'b1;
    end
  endfunction

  // Answer in program order
  function void answer();
    foreach (entries[i]) begin
      mau_op op = entries[i];
      if (op.answered) continue;
      if (op.phantom || !op.has_elements() || is_cleared(op)) begin
        op.answered = 1'b1;
        op.answer_cycle = cycle;
        continue;
      end
      if (settled(op) && decided == null) begin
        decided = op;
        decide_due = cycle + 1 + urange(0, knobs.event_delay_max);
      end
      break;
    end
  endfunction

  function void send_event(mau_op m, int next);
    bit trim = m.mode == MEM_FOF && m.seen_fault > 0;
    event_next = 1'b1;
    event_payload = '0;
    event_payload.kind = trim ? ANS_TRIM : ANS_TRAP;
    event_payload.stag = SCALAR_TAG_W'(m.seq);
    event_payload.tag = m.tag;
    if (!trim) begin
      event_payload.cause = m.seen_cause;
      event_payload.tval = m.seen_tval;
      event_payload.vstart = VSTART_W'(m.seen_fault);
    end
    event_payload.vl = VL_W'(trim ? m.seen_fault : m.evl);
    m.answered = 1'b1;
    m.answer_cycle = next;
    m.stopped = 1'b1;
    m.stop = m.seen_fault;
    m.stop_cycle = next;
    m.stop_kind = trim ? ANS_TRIM : ANS_TRAP;
    events++;
    if (trim) trims++;
    else traps++;
    sb.check(m.seen_fault == m.fault_elem,
             $sformatf("%s decided at element %0d but the lowest fault is %0d", m.name(), m.seen_fault,
                       m.fault_elem));
  endfunction

  // Kill every entry younger than the point, or the point too
  function bit kill_younger(mau_op point, int next, bit with_point);
    int at = -1;
    foreach (entries[i]) if (entries[i] == point) at = with_point ? i : i + 1;
    if (at < 0 || at >= entries.size()) return 1'b0;
    return kill_from(at, next);
  endfunction

  function bit flush_at(mau_op from, int next);
    foreach (entries[i])
      if (entries[i] == from) begin
        flushes++;
        return kill_from(i, next);
      end
    return 1'b0;
  endfunction

  function bit kill_from(int at, int next);
    if (at >= entries.size()) return 1'b0;
    kill_next = 1'b1;
    kill_mask_next = '0;
    next_tag = entries[at].tag;
    for (int i = entries.size() - 1; i >= at; i--) begin
      mau_op op = entries[i];
      if (knobs.refetch) pending.push_front(op.copy());
      kill_mask_next[op.tag] = 1'b1;
      op.killed = 1'b1;
      op.kill_cycle = next;
      if (op == decided) begin
        decided = null;
        decide_due = NEVER;
      end
      if (!op.phantom) killed_ops++;
      entries.delete(i);
    end
    if (last_retire_freed && kill_mask_next[last_retire_tag]) retire_kill_same_cycle++;
    drain_end = next + KILL_DRAIN - 1;
    kills++;
    return 1'b1;
  endfunction

  // Flush from a random unresolved entry
  function bit random_flush(int next);
    int first = -1;
    foreach (entries[i])
      if (!entries[i].resolved && !entries[i].stopped) begin
        first = i;
        break;
      end
    if (first < 0) return 1'b0;
    flushes++;
    return kill_from(urange(first, entries.size() - 1), next);
  endfunction

  // Interrupt point: the youngest entry that has written, which no released store follows.
  // A load has written once it has a granted group and stops after its highest one. A store
  // stops at its release limit. When nothing has written the head stops at its vstart and is
  // killed with the rest.
  function void random_interrupt(int next);
    int candidates[$];
    int youngest_written = -1;
    mau_op y;
    int stop = -1;
    bit after;
    foreach (entries[i]) begin
      if (entries[i].stopped) return;
      if (!entries[i].phantom && entries[i].store && entries[i].release_limit > entries[i].vstart)
        youngest_written = i;
    end
    foreach (entries[i]) begin
      mau_op op = entries[i];
      if (i < youngest_written || !op.resolved || op.phantom || !op.has_elements()) continue;
      if (i != 0 && (op.store ? op.release_limit : op.frontier) <= op.vstart) continue;
      candidates.push_back(i);
    end
    if (candidates.size() == 0) return;
    y = entries[candidates[urange(0, candidates.size() - 1)]];
    irq_kill_head = (y.store ? y.release_limit : y.frontier) <= y.vstart;
    if (irq_kill_head) begin
      stop = y.vstart;
    end else if (y.store) begin
      stop = y.release_limit;
    end else begin
      int per = 32 / y.eb();
      int groups[$];
      for (int g = y.vstart / per; (g + 1) * per <= y.frontier; g++) groups.push_back(g);
      if (groups.size() > 0) stop = (groups[urange(0, groups.size() - 1)] + 1) * per;
    end
    after = stop < 0 || stop >= y.evl;
    irq_next = 1'b1;
    irq_payload = '0;
    irq_payload.stag = SCALAR_TAG_W'(y.seq);
    irq_payload.tag = y.tag;
    irq_payload.after = after;
    irq_payload.vstart = after ? '0 : VSTART_W'(stop);
    if (!after) begin
      y.answered = 1'b1;
      y.answer_cycle = next;
      y.stopped = 1'b1;
      y.stop = stop;
      y.stop_cycle = next;
      y.stop_kind = ANS_INTR;
    end
    irq_point = y;
    irq_kill_due = next + 1;
    interrupts++;
  endfunction

  // Stores release in age order, once every older memory entry has cleared
  function void plan_release(int next);
    bit older_clear = 1'b1;
    if (!chance(knobs.release_pct)) return;
    foreach (entries[i]) begin
      mau_op op = entries[i];
      int limit;
      if (op.phantom) continue;
      if (op.store && op.has_elements()) begin
        if (!op.resolved || !older_clear) return;
        limit = min2(op.frontier, op.end_elem());
        if (op.release_limit < op.end_elem()) begin
          if (op.hold_release || limit <= op.release_limit) return;
          rel_next = 1'b1;
          rel_payload.tag = op.tag;
          rel_payload.limit = VL_W'(limit);
          op.release_before = op.release_limit;
          op.release_limit = limit;
          op.release_cycle = next;
          releases++;
          return;
        end
      end
      if (!is_cleared(op)) older_clear = 1'b0;
    end
  endfunction

  // The head retires once answered, released and done
  function void plan_retire(int next);
    mau_op op;
    if (entries.size() == 0) return;
    op = entries[0];
    if (!op.answered || cycle < op.answer_cycle + op.seed % (knobs.retire_delay_max + 1))
      return;
    if (op == decided || op == irq_point) return;
    if (!op.phantom) begin
      if (op.store && op.has_elements() && op.release_limit < op.end_elem()) return;
      if (!op.store && op.accesses_left(cycle) > 0) return;
    end
    ret_next = 1'b1;
    ret_payload = '0;
    ret_payload.stag = SCALAR_TAG_W'(op.seq);
    ret_payload.tag = op.tag;
    ret_payload.vl = VL_W'(op.evl);
    if (op.stopped) begin
      case (op.stop_kind)
        ANS_TRAP: ret_payload.outcome = RET_TRAPPED;
        ANS_TRIM: ret_payload.outcome = RET_TRIMMED;
        default: ret_payload.outcome = RET_INTERRUPTED;
      endcase
      ret_payload.vstart = op.stop_kind == ANS_TRIM ? '0 : VSTART_W'(op.stop);
      if (op.stop_kind == ANS_TRIM) ret_payload.vl = VL_W'(op.stop);
    end else begin
      ret_payload.outcome = RET_COMPLETE;
    end
    op.retired = 1'b1;
    op.retire_cycle = next;
    void'(entries.pop_front());
    last_retire_freed = 1'b1;
    last_retire_tag = op.tag;
    retirements++;
  endfunction

  function void plan_dispatch(int next);
    if (entries.size() >= NUM_ENTRIES || pending.size() == 0) return;
    if (!pending[0].phantom && chance(knobs.dispatch_gap_pct)) return;
    dispatch(pending.pop_front(), next);
  endfunction

  // Dispatch in the last reset cycle, so that the instruction is presented in the first cycle after it
  function void dispatch_now(mau_op op);
    cycle--;
    dispatch(op, cycle + 1);
    cycle++;
  endfunction

  function void dispatch(mau_op op, int next);
    op.tag = vcu_tag_t'(next_tag);
    next_tag = (next_tag + 1) % NUM_ENTRIES;
    op.dispatched = 1'b1;
    op.disp_cycle = cycle;
    op.seed = $urandom();
    op.present_cycle = cycle + 1 + (chance(knobs.instr_gap_pct) ? urange(0, 3) : 0);
    op.early_beats = knobs.early_beat_pct > 0 && chance(knobs.early_beat_pct);
    op.release_limit = op.vstart;
    op.release_before = op.vstart;
    op.frontier = op.vstart;
    entries.push_back(op);
    dispatched++;
    if (op.phantom) return;
    model.build(op);
    foreach (op.pages[vpn]) tlb.known_pages[vpn] = 1'b1;
    live.push_back(op);
    all_ops.push_back(op);
    instr_q.push_back(op);

    // Mask beat, then the index groups of [vstart, evl)
    op.beats_left = 0;
    if (op.has_elements()) begin
      if (op.masked) begin
        beat_op.push_back(op);
        beat_data.push_back(op.mask);
        op.beats_left++;
      end
      if (op.mode == MEM_INDEXED)
        for (int g = op.first_index_beat(); g <= op.last_index_beat(); g++) begin
          beat_op.push_back(op);
          beat_data.push_back(op.index_beat(g));
          op.beats_left++;
        end
    end

    // Killing a dispatch that took the slot just retired puts the retire and the kill in one cycle
    if (kill_on_reuse && last_retire_freed && op.tag == last_retire_tag) begin
      kill_on_reuse = 1'b0;
      flushes++;
      void'(kill_from(entries.size() - 1, next));
    end
  endfunction

  // Drop what no longer matters to the checks
  function void prune();
    for (int i = live.size() - 1; i >= 0; i--) begin
      mau_op op = live[i];
      if ((op.killed && cycle > op.kill_cycle + KILL_DRAIN) || (op.retired && op.accesses_left(cycle) == 0))
        live.delete(i);
    end
    while (intake_order.size() > 0 && intake_order[0].accesses_owed(cycle) == 0
           && (intake_order[0].accesses_left(cycle) == 0 || intake_order[0].access_closed)
           && (intake_order[0].retired || intake_order[0].dead_at(cycle)))
      void'(intake_order.pop_front());
  endfunction
endclass
