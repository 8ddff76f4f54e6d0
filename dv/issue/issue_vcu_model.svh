// VCU model: dispatch, retirement, kills, stops

typedef struct {
  int at;
  logic [NUM_ENTRIES-1:0] mask;
} issue_kill_t;

class issue_vcu_model;
  issue_knobs knobs;
  issue_fu_model fus[NUM_FUS];
  issue_instr entries[$];
  issue_instr queue[$];
  issue_instr all[$];
  int cycle;
  int next_tag;
  int next_stag;
  int drain_end = -1;
  int generated;
  issue_instr blocked_by;
  issue_instr last_dispatched;
  issue_instr just_killed[$];
  int just_killed_cycle = -1;
  int stop_kill_meets;
  bit dispatch_off;
  bit irq_this_cycle;
  issue_stop_e irq_kind;

  // Scheduled notices
  issue_kill_t kills[$];
  bit event_due;
  int event_at;
  answer_t event_payload;
  bit record_due;
  int record_at;
  retire_t record_payload;

  // Directed control
  bit force_kill;
  int force_kill_from = -1;
  bit force_trap;
  answer_kind_e force_trap_kind = ANS_TRAP;
  issue_instr force_trap_instr;
  int force_trap_elem;
  bit force_irq;
  int force_irq_variant;
  issue_instr force_irq_instr;
  int force_irq_elem;
  issue_instr force_kill_instr;
  int retire_hold_until = -1;
  issue_instr replace_victim;
  issue_instr replace_target;
  bit replace_armed;

  // Counts
  int dispatched;
  int retirements;
  int redispatches;
  int kills_sent;
  int killed_instrs;
  int staged_kills;
  int traps;
  int trims;
  int irq_stops;
  int irq_after;
  int irq_head;
  int irq_idle;
  int replaces;

  function new(issue_knobs knobs);
    this.knobs = knobs;
  endfunction

  function void reset();
    foreach (entries[i]) foreach (fus[f]) fus[f].forget(entries[i]);
    entries.delete();
    kills.delete();
    event_due = 1'b0;
    record_due = 1'b0;
    next_tag = 0;
    drain_end = -1;
    blocked_by = null;
    replace_armed = 1'b0;
    replace_target = null;
  endfunction

  function bit idle();
    return entries.size() == 0 && queue.size() == 0 && kills.size() == 0 && !event_due && !record_due;
  endfunction

  function void add(issue_instr instr);
    queue.push_back(instr);
    all.push_back(instr);
  endfunction

  function int index_of(issue_instr instr);
    foreach (entries[i]) if (entries[i] == instr) return i;
    return -1;
  endfunction

  function bit tag_busy(int tag);
    foreach (entries[i]) if (int'(entries[i].tag) == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Kill every entry from position first on, at the end of this cycle
  function void kill_from(int first, int t);
    issue_kill_t kill;
    if (first >= entries.size()) return;
    kill.at = t + 1;
    kill.mask = '0;
    next_tag = int'(entries[first].tag);
    next_stag = int'(entries[first].stag);
    for (int i = entries.size() - 1; i >= first; i--) begin
      issue_instr instr = entries[i];
      kill.mask[instr.tag] = 1'b1;
      instr.vcu_kill_cycle = t;
      if (just_killed_cycle != t) just_killed.delete();
      just_killed_cycle = t;
      just_killed.push_back(instr);
      if (instr.dispatch_cycle == t) staged_kills++;
      foreach (fus[f]) fus[f].notice_kill(instr, t + 1);
      if (blocked_by == instr) blocked_by = null;
      killed_instrs++;
      entries.delete(i);
    end
    kills.push_back(kill);
    kills_sent++;
    drain_end = max2(drain_end, t + KILL_DRAIN);
  endfunction

  // Stop an instruction at an element from the notice cycle on
  function void stop(issue_instr instr, int elem, int notice, issue_stop_e kind);
    instr.vcu_stop = elem;
    instr.vcu_stop_cycle = notice;
    instr.stop_kind = kind;
    foreach (fus[f]) fus[f].notice_stop(instr);
  endfunction

  // Lowest legal stop: above the first element of every group already reported, except for a
  // store, whose data groups the store FU can hand over before the trap is decided
  function int stop_floor(issue_instr instr);
    int floor = instr.vstart;
    if (instr.fu == FU_STORE) return floor;
    if (instr.end_reported) return instr.evl;
    foreach (instr.reported[i]) if (instr.reported[i]) floor = max2(floor, instr.group_start(i) + 1);
    return floor;
  endfunction

  // Interrupt stops of an instruction that has written: a group boundary above vstart, or for a
  // store a release limit above vstart
  function void stop_points(issue_instr instr, ref int stops[$]);
    int floor = max2(stop_floor(instr), instr.vstart + 1);
    stops.delete();
    if (instr.fu == FU_STORE) begin
      for (int e = floor; e < instr.evl; e++) stops.push_back(e);
      return;
    end
    for (int g = instr.first_group + 1; g < instr.first_group + instr.groups; g++)
      if (g * instr.elems >= floor && g * instr.elems < instr.evl) stops.push_back(g * instr.elems);
  endfunction

  function bit retire_ready(issue_instr head, int t);
    if (t < head.dispatch_cycle + 1) return 1'b0;
    if (head.vcu_stop_cycle < NEVER && t < head.vcu_stop_cycle) return 1'b0;
    if (head.last_report >= t) return 1'b0;
    return head.owed_done(head.vcu_stop);
  endfunction

  // Drive the VCU's outputs of this cycle and decide the next ones
  function void drive(ref issue_in_t in, input int t);
    bit dispatched_now = 1'b0;
    cycle = t;
    irq_this_cycle = 1'b0;

    // Scheduled notices
    if (record_due && record_at == t) begin
      in.ret_valid = 1'b1;
      in.ret = record_payload;
      record_due = 1'b0;
    end
    if (kills.size() > 0 && kills[0].at == t) begin
      in.kill_valid = 1'b1;
      in.kill_mask = kills[0].mask;
      void'(kills.pop_front());
    end
    if (event_due && event_at == t) begin
      in.ans_event_valid = 1'b1;
      in.ans_event = event_payload;
      event_due = 1'b0;
    end

    // Retire the head
    if (entries.size() > 0 && t > retire_hold_until && retire_ready(entries[0], t) && chance(int'(knobs.retire_pct))) begin
      issue_instr head = entries.pop_front();
      head.retire_cycle = t;
      record_due = 1'b1;
      record_at = t + 1;
      record_payload = random_retire_t();
      record_payload.stag = head.stag;
      record_payload.tag = head.tag;
      record_payload.vl = VL_W'(head.evl);
      record_payload.outcome = head.stop_kind == STOP_NONE ? RET_COMPLETE :
          head.stop_kind == STOP_TRAP ? RET_TRAPPED : head.stop_kind == STOP_TRIM ? RET_TRIMMED : RET_INTERRUPTED;
      retirements++;
      if (blocked_by == head) blocked_by = null;
    end

    // Interrupt accept, which takes the cycle from dispatch
    if (!event_due && (force_irq || (knobs.irq_pm > 0 && urange(0, 999) < knobs.irq_pm)
                       || (knobs.irq_pm > 0 && just_killed_cycle == t - 1 && chance(40))))
      void'(accept_irq(in, t));

    // Dispatch, into the slot of a head retiring in this cycle too
    if (!irq_this_cycle && !dispatch_off && t > drain_end && blocked_by == null && queue.size() > 0
        && !chance(int'(knobs.dispatch_gap_pct))) begin
      issue_instr instr = queue[0];
      int tag = next_tag;
      issue_instr victim = null;
      // A named target holds the dispatch back until it can be replaced
      if (replace_armed) begin
        foreach (entries[i])
          if (entries[i].dispatch_cycle < t - 2 && entries[i].vcu_stop == NEVER
              && (replace_target == null || entries[i] == replace_target))
            victim = entries[i];
        if (victim != null) tag = int'(victim.tag);
      end
      if (victim != null || (!tag_busy(tag) && !(replace_armed && replace_target != null))) begin
        void'(queue.pop_front());
        instr.tag = vcu_tag_t'(tag);
        instr.stag = scalar_tag_t'(next_stag);
        instr.dispatch_cycle = t;
        instr.order = dispatched;
        if (record_due && record_at == t + 1 && record_payload.tag == vcu_tag_t'(tag)) redispatches++;
        if (victim != null) begin
          victim.forgotten = 1'b1;
          foreach (fus[f]) fus[f].forget(victim);
          entries.delete(index_of(victim));
          replace_victim = victim;
          replace_target = null;
          replace_armed = 1'b0;
          replaces++;
        end else next_tag = (next_tag + 1) % NUM_ENTRIES;
        next_stag = (next_stag + 1) % (1 << SCALAR_TAG_W);
        entries.push_back(instr);
        last_dispatched = instr;
        in.disp_valid = 1'b1;
        in.disp = instr.payload();
        dispatched++;
        dispatched_now = 1'b1;
      end
    end

    // Kill and trap decisions, which include this cycle's dispatch
    if (!irq_this_cycle && !event_due) begin
      if (force_trap || (knobs.trap_pm > 0 && urange(0, 999) < knobs.trap_pm)) decide_trap(t);
      else if (force_kill || (knobs.flush_pm > 0 && urange(0, 999) < knobs.flush_pm)) decide_flush(t);
    end
  endfunction

  // Flush of a youngest suffix
  function void decide_flush(int t);
    int first = -1;
    if (entries.size() == 0) return;
    if (force_kill) begin
      for (int i = 0; i < entries.size(); i++)
        if (force_kill_instr != null ? entries[i] == force_kill_instr : entries[i].dispatch_cycle >= force_kill_from) begin
          first = i;
          break;
        end
      if (first < 0) return;
      force_kill = 1'b0;
      force_kill_instr = null;
    end else begin
      first = urange(0, entries.size() - 1);
      if (chance(50)) first = max2(first, entries.size() - 2);
    end
    kill_from(first, t);
  endfunction

  // Trap or trim of a memory instruction, with a kill of every younger entry
  function void decide_trap(int t);
    issue_instr candidates[$];
    issue_instr victim;
    int floor;
    int elem;
    answer_kind_e kind;
    if (force_trap) begin
      if (force_trap_instr == null || index_of(force_trap_instr) < 0) return;
      victim = force_trap_instr;
      elem = force_trap_elem;
      kind = force_trap_kind;
      force_trap = 1'b0;
    end else begin
      foreach (entries[i])
        if (entries[i].memory() && entries[i].dispatch_cycle <= t - 1 && entries[i].vcu_stop == NEVER
            && entries[i].steps.size() > 0 && stop_floor(entries[i]) < entries[i].evl)
          candidates.push_back(entries[i]);
      if (candidates.size() == 0) return;
      victim = candidates[urange(0, candidates.size() - 1)];
      floor = stop_floor(victim);
      kind = chance(35) && victim.fu == FU_LOAD ? ANS_TRIM : ANS_TRAP;
      elem = urange(floor, victim.evl - 1);
    end
    if (kind == ANS_TRIM && elem == 0) kind = ANS_TRAP;
    event_due = 1'b1;
    event_at = t + 1;
    event_payload = random_answer_t();
    event_payload.kind = kind;
    event_payload.stag = victim.stag;
    event_payload.tag = victim.tag;
    if (kind == ANS_TRAP) begin
      event_payload.vstart = VSTART_W'(elem);
      event_payload.vl = VL_W'(urange(elem + 1, 256));
      traps++;
    end else begin
      event_payload.vstart = '0;
      event_payload.vl = VL_W'(elem);
      trims++;
    end
    stop(victim, elem, t + 1, kind == ANS_TRAP ? STOP_TRAP : STOP_TRIM);
    kill_from(index_of(victim) + 1, t);
  endfunction

  // Interrupt accept at a legal point; returns whether one was sent
  function bit accept_irq(ref issue_in_t in, input int t);
    int variant;
    issue_instr point;
    issue_instr candidates[$];
    foreach (entries[i]) if (entries[i].vcu_stop < NEVER) return 1'b0;

    // A flush of the previous cycle can kill the point that the accept names, so the stop and
    // the broadcast meet in one cycle and the kill wins
    if (!force_irq && in.kill_valid && kills.size() == 0 && just_killed_cycle == t - 1 && chance(50)) begin
      foreach (just_killed[i])
        if (just_killed[i].dispatch_cycle <= t - 2 && just_killed[i].steps.size() > 0) begin
          point = just_killed[i];
          in.irq_accept = random_irq_accept_t();
          in.irq_accept_valid = 1'b1;
          in.irq_accept.after = 1'b0;
          in.irq_accept.idle = 1'b0;
          in.irq_accept.stag = point.stag;
          in.irq_accept.tag = point.tag;
          in.irq_accept.vstart = VSTART_W'(urange(point.vstart, point.evl));
          irq_this_cycle = 1'b1;
          irq_kind = STOP_IRQ;
          stop_kill_meets++;
          return 1'b1;
        end
    end
    if (kills.size() > 0) return 1'b0;
    in.irq_accept = random_irq_accept_t();
    in.irq_accept.after = 1'b0;
    in.irq_accept.idle = 1'b0;

    // Empty table, taken now and then only, so that most accepts find an instruction to stop
    if (entries.size() == 0) begin
      if (!force_irq && chance(75)) return 1'b0;
      in.irq_accept_valid = 1'b1;
      in.irq_accept.idle = 1'b1;
      in.irq_accept.stag = '0;
      in.irq_accept.tag = '0;
      in.irq_accept.vstart = '0;
      irq_idle++;
      irq_this_cycle = 1'b1;
      irq_kind = STOP_NONE;
      force_irq = 1'b0;
      return 1'b1;
    end
    variant = force_irq ? force_irq_variant : chance(60) ? 0 : urange(1, 2);
    foreach (entries[i]) if (entries[i].dispatch_cycle <= t - 2) candidates.push_back(entries[i]);
    if (candidates.size() == 0) return 1'b0;
    irq_kind = STOP_IRQ;
    case (variant)
      // Stop mid-instruction above every reported group
      0: begin
        issue_instr stoppable[$];
        int points[$];
        int stop_at;
        foreach (candidates[i]) begin
          stop_points(candidates[i], points);
          if (points.size() > 0 && !candidates[i].end_dst() && candidates[i].kind != KIND_COMPRESS)
            stoppable.push_back(candidates[i]);
        end
        if (stoppable.size() == 0) return 1'b0;
        point = stoppable[urange(0, stoppable.size() - 1)];
        stop_points(point, points);
        stop_at = points[urange(0, points.size() - 1)];
        in.irq_accept.vstart = VSTART_W'(stop_at);
        stop(point, stop_at, t, STOP_IRQ);
        blocked_by = point;
        irq_stops++;
      end
      // Directed stop of one instruction at one element
      3: begin
        point = force_irq_instr;
        if (point == null || index_of(point) < 0 || point.dispatch_cycle > t - 2) return 1'b0;
        in.irq_accept.vstart = VSTART_W'(force_irq_elem);
        stop(point, force_irq_elem, t, STOP_IRQ);
        blocked_by = point;
        irq_stops++;
      end
      // After a point, which stops nothing
      1: begin
        point = candidates[urange(0, candidates.size() - 1)];
        in.irq_accept.after = 1'b1;
        in.irq_accept.vstart = '0;
        blocked_by = point;
        irq_after++;
        irq_kind = STOP_NONE;
      end
      // Head with nothing written: stopped at its vstart and killed with every younger entry
      default: begin
        point = entries[0];
        if (point.dispatch_cycle > t - 2 || point.reports > 0) return 1'b0;
        in.irq_accept.vstart = VSTART_W'(point.vstart);
        stop(point, point.vstart, t, STOP_IRQ_HEAD);
        irq_head++;
        irq_kind = STOP_IRQ_HEAD;
      end
    endcase
    in.irq_accept_valid = 1'b1;
    in.irq_accept.stag = point.stag;
    in.irq_accept.tag = point.tag;
    irq_this_cycle = 1'b1;
    force_irq = 1'b0;
    kill_from(variant == 2 ? 0 : index_of(point) + 1, t);
    return 1'b1;
  endfunction
endclass
