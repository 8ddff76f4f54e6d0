// Reference model and checks of every port

typedef class issue_scoreboard;
typedef class issue_coverage;

// One operand read and the beat it owes
typedef struct {
  issue_instr instr;
  vreg_t reg_num;
  int cycle;
  logic [VLEN-1:0] data;
} issue_read_t;

class issue_ref_model;
  localparam int LIVENESS_CYCLES = 16;
  issue_scoreboard sb;
  issue_coverage coverage;
  issue_rf_model rf;
  int cycle;
  bit strays_allowed;

  // Instructions by age, and the memory instructions whose reads are owed
  issue_instr instrs[$];
  issue_instr jobs[$];
  issue_read_t beats[$];
  issue_read_t watch[$];
  int last_broadcast = -100;

  // Beat buffer entries in read order. A discarded beat may keep its entry until every beat ahead
  // of it has left, so it stays here while an owed beat is ahead of it.
  issue_read_t entries[$];

  // Error bits the traffic so far calls for, the cycle of the input behind each, and bits that
  // the traffic may set without calling for them
  logic [ISSUE_ERR_W-1:0] expected_errors;
  int expected_cycle[ISSUE_ERR_W];
  logic [ISSUE_ERR_W-1:0] allowed_errors;

  // What the check of this cycle matched, for the update
  issue_instr cand[NUM_FUS];
  issue_instr read_job;
  vreg_t read_reg;

  // Last cycle's ports, for stability
  bit step_waiting[NUM_FUS];
  issue_step_t waiting_step[NUM_FUS];
  issue_instr waiting_instr[NUM_FUS];
  int present_since[NUM_FUS];
  bit beat_waiting;
  mau_operand_t waiting_beat;
  issue_instr waiting_beat_instr;

  // Latency of each FU's next step
  bit check_latency = 1'b1;
  int key_seq[NUM_FUS];
  int key_index[NUM_FUS];
  int free_since[NUM_FUS];
  bit exempt[NUM_FUS];
  bit late_reported[NUM_FUS];
  int notice_cycle = -100;
  int read_cycle = -100;

  // Liveness of the next owed read
  int due_order = -1;
  int due_index;
  int due_since = NEVER;
  bit due_reported;
  int worst_read_wait;

  // Counts and figures
  int steps_taken;
  int steps_dropped;
  int held_raw;
  int held_waw;
  int held_war;
  int reads;
  int beats_taken;
  int beats_dropped;
  int killed_presented;
  int killed_beats_presented;
  int late_killed = -1;
  int worst_first_step = -1;
  int stop_drops;

  function new(issue_rf_model rf);
    this.rf = rf;
    foreach (key_seq[f]) key_seq[f] = -1;
  endfunction

  function void expect_error(issue_err_bit_e bit_index, string why, int from = -1);
    if (!expected_errors[bit_index]) begin
      expected_errors[bit_index] = 1'b1;
      expected_cycle[bit_index] = from < 0 ? cycle : from;
      $display("cycle %0d: error %s expected from cycle %0d: %s", cycle, bit_index.name(),
               expected_cycle[bit_index], why);
    end
  endfunction

  function void reset();
    foreach (instrs[i]) instrs[i].reset_lost = 1'b1;
    instrs.delete();
    jobs.delete();
    beats.delete();
    watch.delete();
    entries.delete();
    last_broadcast = -100;
    expected_errors = '0;
    allowed_errors = '0;
    foreach (step_waiting[f]) begin
      step_waiting[f] = 1'b0;
      key_seq[f] = -1;
    end
    beat_waiting = 1'b0;
    due_order = -1;
    notice_cycle = cycle;
  endfunction

  function bit idle();
    foreach (instrs[i]) if (!instrs[i].dead(cycle + 1)) return 1'b0;
    return beats.size() == 0 && jobs.size() == 0;
  endfunction

  function bit drain_open(int t);
    return t >= last_broadcast && t < last_broadcast + KILL_DRAIN;
  endfunction

  // The instruction that a step, report or stop with this tag names in cycle t
  function issue_instr find(vcu_tag_t tag, int t, bit staged_too = 1'b0);
    issue_instr found = null;
    foreach (instrs[i])
      if (instrs[i].tag == tag && !instrs[i].dead(t) && (instrs[i].joined || staged_too)) found = instrs[i];
    return found;
  endfunction

  // Latest instruction with the tag, dead or not, for messages
  function issue_instr any_with_tag(vcu_tag_t tag);
    issue_instr found = null;
    foreach (instrs[i]) if (instrs[i].tag == tag) found = instrs[i];
    return found;
  endfunction

  function string fate(issue_instr instr);
    if (instr == null) return "no instruction";
    if (instr.kill_cycle < NEVER) return $sformatf("%s killed by the broadcast in cycle %0d", instr.name(), instr.kill_cycle);
    if (instr.drop_cycle < NEVER) return $sformatf("%s replaced in cycle %0d", instr.name(), instr.drop_cycle);
    if (instr.free_cycle < NEVER) return $sformatf("%s freed by the record in cycle %0d", instr.name(), instr.free_cycle);
    if (instr.stop_cycle < NEVER)
      return $sformatf("%s stopped at %0d in cycle %0d (%0d of %0d steps left below)", instr.name(), instr.stop_elem,
                       instr.stop_cycle, instr.end_step, instr.steps.size());
    return instr.name();
  endfunction

  static function string step_text(issue_step_t step);
    return $sformatf("tag %0d (%0d,%0d) elems %0d..%0d lanes %b first %b last %b dst v%0d src v%0d/v%0d/v%0d read %s write %s",
                     step.tag, step.group, step.field, step.elem_lo, step.elem_hi, step.lanes, step.first, step.last,
                     step.dst_reg, step.src_reg[0], step.src_reg[1], step.src_reg[2], regs_text(step.read_regs),
                     regs_text(step.write_regs));
  endfunction

  static function string ref_text(issue_instr instr, int index);
    issue_ref_step_t step = instr.steps[index];
    return $sformatf("tag %0d (%0d,%0d) elems %0d..%0d lanes %b first %b last %b dst v%0d src v%0d/v%0d/v%0d read %s write %s",
                     instr.tag, step.group, step.field, step.elem_lo, step.elem_hi, step.lanes, step.first, step.last,
                     step.dst_reg, step.src_reg[0], step.src_reg[1], step.src_reg[2], regs_text(step.read_regs),
                     regs_text(step.write_regs));
  endfunction

  // Next step of an FU: the oldest instruction of the FU in the block with steps left
  function issue_instr next_of(int fu, int t);
    foreach (instrs[i])
      if (int'(instrs[i].fu) == fu && instrs[i].joined && !instrs[i].dead(t) && instrs[i].accept < instrs[i].end_step)
        return instrs[i];
    return null;
  endfunction

  // Instruction in the dispatch stage that will be the FU's next once it joins
  function issue_instr staged_of(int fu);
    foreach (instrs[i])
      if (int'(instrs[i].fu) == fu && instrs[i].dispatch_cycle == cycle - 1 && !instrs[i].dead(cycle)
          && instrs[i].steps.size() > 0)
        return instrs[i];
    return null;
  endfunction

  // Holds on a step from every older instruction; returns a description, empty when none
  function string holds(issue_instr instr, int index, output bit raw, output bit waw, output bit war);
    issue_ref_step_t step = instr.steps[index];
    string text = "";
    raw = 1'b0;
    waw = 1'b0;
    war = 1'b0;
    foreach (instrs[i]) begin
      issue_instr older = instrs[i];
      reg_mask_t w;
      reg_mask_t r;
      if (older.order >= instr.order) break;
      if (older.dead(cycle) || !older.joined) continue;
      w = older.write_set();
      r = older.read_set();
      if ((step.read_regs & w) != '0) begin
        raw = 1'b1;
        text = {text, $sformatf(" read after write of %s by %s;", regs_text(step.read_regs & w), older.name())};
      end
      if ((step.write_regs & w) != '0) begin
        waw = 1'b1;
        text = {text, $sformatf(" write after write of %s by %s;", regs_text(step.write_regs & w), older.name())};
      end
      if ((step.write_regs & r) != '0) begin
        war = 1'b1;
        text = {text, $sformatf(" write after read of %s by %s;", regs_text(step.write_regs & r), older.name())};
      end
    end
    return text;
  endfunction

  // Check every output of the cycle against the model
  function void check(issue_in_t in, issue_out_t out);
    for (int f = 0; f < NUM_FUS; f++) check_fu(f, in, out);
    check_read(out);
    check_read_due(out);
    check_beat(in, out);
  endfunction

  function void check_fu(int f, issue_in_t in, issue_out_t out);
    issue_instr instr = next_of(f, cycle);
    bit valid = out.step_valid[f] === 1'b1;
    bit raw;
    bit waw;
    bit war;
    string held = "";
    issue_instr track;
    cand[f] = null;

    // Stability of a step that was not taken; a notice that drops it may withdraw it
    if (step_waiting[f]) begin
      issue_instr prior = waiting_instr[f];
      bit excused = prior == null || prior.gone_cycle() <= cycle || stop_now(prior, in)
          || (prior.stop_cycle < cycle && prior.accept >= prior.end_step);
      if (prior != null && !prior.dead(cycle) && in.kill_valid && in.kill_mask[prior.tag])
        coverage.event_cg.sample(issue_coverage::EVENT_KILL_WAITING);
      if (!excused && (!valid || out.step[f] !== waiting_step[f]))
        sb.fail($sformatf("FU %0d: step %s %s without a notice, now %s", f, step_text(waiting_step[f]),
                          valid ? "changed" : "withdrawn", valid ? step_text(out.step[f]) : "nothing"));
    end

    // Latency of the next step, followed from the dispatch stage on
    track = instr != null ? instr : staged_of(f);
    if (track != null) begin
      held = holds(track, track.accept, raw, waw, war);
      if (key_seq[f] != track.order || key_index[f] != track.accept) begin
        key_seq[f] = track.order;
        key_index[f] = track.accept;
        free_since[f] = held == "" ? cycle : NEVER;
        exempt[f] = notice_cycle >= cycle - 1 || read_cycle >= cycle - 1;
        late_reported[f] = 1'b0;
      end else if (held != "") begin
        free_since[f] = NEVER;
        exempt[f] = 1'b0;
      end else if (free_since[f] == NEVER) begin
        free_since[f] = cycle;
        exempt[f] = notice_cycle >= cycle - 1 || read_cycle >= cycle - 1;
      end
      if (held != "" && instr != null) begin
        held_raw += int'(raw);
        held_waw += int'(waw);
        held_war += int'(war);
      end
      // A step freed next to a notice or a read has no latency figure, but it must still come
      if (instr != null && !valid && free_since[f] < NEVER && !late_reported[f] && (check_latency || exempt[f])) begin
        int due = exempt[f] ? free_since[f] + LIVENESS_CYCLES : max2(instr.dispatch_cycle + 3, free_since[f] + 2);
        if (cycle >= due) begin
          late_reported[f] = 1'b1;
          sb.fail($sformatf("FU %0d: step %s of %s not presented by cycle %0d: dispatched in %0d, no hold since %0d",
                            f, ref_text(instr, instr.accept), instr.name(), due, instr.dispatch_cycle, free_since[f]));
        end
      end
    end else key_seq[f] = -1;

    if (!valid) begin
      step_waiting[f] = 1'b0;
      return;
    end

    // The presented step must be the FU's next step
    if (instr == null || out.step[f].tag != instr.tag) begin
      issue_instr other = any_with_tag(out.step[f].tag);
      if (other != null && other.dead(cycle)) late_killed = max2(late_killed, cycle - other.gone_cycle());
      if (instr == null)
        sb.fail($sformatf("FU %0d: step %s presented, but the FU owes no step (tag %0d is %s)", f,
                          step_text(out.step[f]), out.step[f].tag, fate(other)));
      else
        sb.fail($sformatf("FU %0d: step %s presented, but the next step in program order is %s of %s (tag %0d is %s)",
                          f, step_text(out.step[f]), ref_text(instr, instr.accept), instr.name(), out.step[f].tag,
                          fate(other)));
      step_waiting[f] = 1'b0;
      return;
    end
    cand[f] = instr;
    if (in.kill_valid && in.kill_mask[instr.tag]) killed_presented++;
    compare_step(f, instr, out.step[f]);
    if (held != "")
      sb.fail($sformatf("FU %0d: step (%0d,%0d) of %s presented while held:%s", f, instr.steps[instr.accept].group,
                        instr.steps[instr.accept].field, instr.name(), held));
    if (instr.accept == 0 && instr.first_present == NEVER) begin
      instr.first_present = cycle;
      worst_first_step = max2(worst_first_step, cycle - instr.dispatch_cycle);
    end
    if (!step_waiting[f] || waiting_instr[f] != instr || waiting_step[f] !== out.step[f]) present_since[f] = cycle;
    step_waiting[f] = in.step_ready[f] !== 1'b1;
    waiting_step[f] = out.step[f];
    waiting_instr[f] = instr;
  endfunction

  // A notice of this cycle may withdraw the waiting step: a kill, a retire record, or a stop at or
  // below the first element of its group. A step of a group that starts below the stop stays.
  function bit stop_now(issue_instr instr, issue_in_t in);
    int stop = NEVER;
    if (in.kill_valid && in.kill_mask[instr.tag]) return 1'b1;
    if (in.ret_valid && in.ret.tag == instr.tag) return 1'b1;
    if (in.ans_event_valid && in.ans_event.tag == instr.tag && in.ans_event.kind inside {ANS_TRAP, ANS_TRIM})
      stop = in.ans_event.kind == ANS_TRAP ? int'(in.ans_event.vstart) : int'(in.ans_event.vl);
    if (in.irq_accept_valid && in.irq_accept.tag == instr.tag && !in.irq_accept.after && !in.irq_accept.idle)
      stop = min2(stop, int'(in.irq_accept.vstart));
    return instr.accept < instr.steps.size() && instr.group_start(instr.accept) >= stop;
  endfunction

  function void compare_step(int f, issue_instr instr, issue_step_t got);
    issue_ref_step_t want = instr.steps[instr.accept];
    string diff = "";
    if (int'(got.group) != want.group % MAX_GROUPS) diff = {diff, " group"};
    if (int'(got.field) != want.field) diff = {diff, " field"};
    if (int'(got.elem_lo) != want.elem_lo % MAX_ELEMS) diff = {diff, " elem_lo"};
    if (int'(got.elem_hi) != want.elem_hi % MAX_ELEMS) diff = {diff, " elem_hi"};
    if (got.lanes !== want.lanes) diff = {diff, " lanes"};
    if (got.first !== want.first) diff = {diff, " first"};
    if (got.dst_reg !== want.dst_reg) diff = {diff, " dst_reg"};
    if (got.src_reg !== want.src_reg) diff = {diff, " src_reg"};
    if (got.read_regs !== want.read_regs) diff = {diff, " read_regs"};
    if (got.write_regs !== want.write_regs) diff = {diff, " write_regs"};

    // last follows the end as it stood when the step was formed
    if (got.last === 1'b1) begin
      if (instr.accept != instr.end_step - 1) diff = {diff, " last"};
    end else if (got.last === 1'b0) begin
      if (instr.accept == instr.end_step - 1
          && !(instr.stop_cycle < NEVER && instr.stop_cycle >= present_start(f, instr, got) - 1))
        diff = {diff, " last"};
    end else diff = {diff, " last"};
    if (diff != "")
      sb.fail($sformatf("FU %0d: step of %s differs in%s: got %s, want %s; shape %s", f, instr.name(), diff,
                        step_text(got), ref_text(instr, instr.accept), instr.shape_text()));
  endfunction

  function int present_start(int f, issue_instr instr, issue_step_t got);
    if (step_waiting[f] && waiting_instr[f] == instr && waiting_step[f] === got) return present_since[f];
    return cycle;
  endfunction

  // Operand reads: the next read in program order, after every older write of its register
  function void check_read(issue_out_t out);
    read_job = null;
    if (out.rf_read_valid !== 1'b1) begin
      if (read_held()) coverage.event_cg.sample(issue_coverage::EVENT_READ_HELD);
      return;
    end
    foreach (jobs[i]) begin
      issue_instr job = jobs[i];
      if (job.reset_lost || job.kill_cycle < cycle || job.drop_cycle < cycle || job.overflow) continue;
      if (job.next_read >= job.reads.size()) continue;
      read_job = job;
      break;
    end
    if (read_job == null) begin
      sb.fail($sformatf("register read of v%0d, but no read is owed", out.rf_read_reg));
      return;
    end
    if (cycle < read_job.dispatch_cycle + 1)
      sb.fail($sformatf("read for %s in its dispatch cycle", read_job.name()));
    // Follow a wrong read with the register actually read, so that later checks name the right one
    read_reg = out.rf_read_reg;
    if (out.rf_read_reg !== read_job.reads[read_job.next_read]) begin
      sb.fail($sformatf("register read of v%0d, but the next read is v%0d, read %0d of %0d for %s; shape %s",
                        out.rf_read_reg, read_job.reads[read_job.next_read], read_job.next_read + 1,
                        read_job.reads.size(), read_job.name(), read_job.shape_text()));
      return;
    end

    // Reads of a freed instruction wait for nothing
    if (read_job.free_cycle >= cycle)
      foreach (instrs[i]) begin
        issue_instr older = instrs[i];
        if (older.order >= read_job.order) break;
        if (older.dead(cycle) || !older.joined) continue;
        if (older.write_set()[out.rf_read_reg])
          sb.fail($sformatf("read of v%0d for %s while older %s still writes it", out.rf_read_reg,
                            read_job.name(), older.name()));
      end
  endfunction

  // The next owed read may wait only for an older write of its register or for a free beat buffer
  // entry. No figure bounds the read itself, so it gets the liveness bound of the steps: a read
  // lost by the block then fails here rather than at the cycle watchdog. Room is counted from the
  // entries, which keep a discarded beat while an owed beat is ahead of it, so a block that frees
  // such an entry at once and one that waits both pass.
  function void check_read_due(issue_out_t out);
    issue_instr job = null;
    foreach (jobs[i])
      if (!jobs[i].reset_lost && jobs[i].kill_cycle > cycle && jobs[i].drop_cycle > cycle && !jobs[i].overflow
          && jobs[i].next_read < jobs[i].reads.size()) begin
        job = jobs[i];
        break;
      end
    if (job == null) begin
      due_order = -1;
      return;
    end
    if (job.order != due_order || job.next_read != due_index) begin
      due_order = job.order;
      due_index = job.next_read;
      due_since = NEVER;
      due_reported = 1'b0;
    end
    if (out.rf_read_valid === 1'b1 || cycle < job.dispatch_cycle + 1 || read_held() || entries.size() >= BEAT_DEPTH) begin
      if (out.rf_read_valid === 1'b1 && due_since < NEVER) worst_read_wait = max2(worst_read_wait, cycle - due_since);
      due_since = NEVER;
      return;
    end
    if (due_since == NEVER) due_since = cycle;
    if (!due_reported && cycle >= due_since + LIVENESS_CYCLES) begin
      due_reported = 1'b1;
      sb.fail($sformatf("owed read %0d of %0d (v%0d) not made by cycle %0d, with no older write of it and a free beat buffer entry since cycle %0d: %s",
                        job.next_read + 1, job.reads.size(), job.reads[job.next_read], cycle, due_since, fate(job)));
    end
  endfunction

  // The next owed read waits for an older write of its register
  function bit read_held();
    foreach (jobs[i]) begin
      issue_instr job = jobs[i];
      if (job.reset_lost || job.kill_cycle <= cycle || job.drop_cycle <= cycle || job.overflow) continue;
      if (job.next_read >= job.reads.size()) continue;
      if (job.free_cycle < cycle || cycle < job.dispatch_cycle + 1) return 1'b0;
      foreach (instrs[k]) begin
        if (instrs[k].order >= job.order) break;
        if (!instrs[k].dead(cycle) && instrs[k].joined && instrs[k].write_set()[job.reads[job.next_read]]) return 1'b1;
      end
      return 1'b0;
    end
    return 1'b0;
  endfunction

  // Beats leave in read order with the data of their read
  function void check_beat(issue_in_t in, issue_out_t out);
    bit valid = out.opnd_valid === 1'b1;
    if (beat_waiting) begin
      issue_instr prior = waiting_beat_instr;
      bit excused = prior == null || prior.kill_cycle <= cycle || prior.drop_cycle <= cycle;
      if (!excused && (!valid || out.opnd !== waiting_beat))
        sb.fail($sformatf("operand beat for tag %0d %s without a kill", waiting_beat.tag,
                          valid ? "changed" : "withdrawn"));
    end
    beat_waiting = 1'b0;
    if (!valid) return;

    // Beats of a killed instruction go no later than the broadcast cycle
    while (beats.size() > 0) begin
      issue_read_t head = beats[0];
      int gone = min2(head.instr.kill_cycle, head.instr.drop_cycle);
      if (gone < cycle || (gone == cycle && (out.opnd.tag != head.instr.tag || out.opnd.data !== head.data))) begin
        void'(beats.pop_front());
        beats_dropped++;
      end else break;
    end
    if (beats.size() == 0) begin
      issue_instr other = any_with_tag(out.opnd.tag);
      if (other != null && other.gone_cycle() < cycle) late_killed = max2(late_killed, cycle - other.gone_cycle());
      sb.fail($sformatf("operand beat for tag %0d presented with no beat owed (tag %0d is %s)", out.opnd.tag,
                        out.opnd.tag, fate(other)));
      return;
    end
    if (out.opnd.tag !== beats[0].instr.tag || out.opnd.data !== beats[0].data) begin
      issue_instr other = any_with_tag(out.opnd.tag);
      if (other != null && other.gone_cycle() < cycle) late_killed = max2(late_killed, cycle - other.gone_cycle());
      sb.fail($sformatf("operand beat tag %0d data %h..., want tag %0d data %h... (v%0d read in cycle %0d for %s)",
                        out.opnd.tag, out.opnd.data[63:0], beats[0].instr.tag, beats[0].data[63:0],
                        beats[0].reg_num, beats[0].cycle, beats[0].instr.name()));
    end
    if (in.kill_valid && in.kill_mask[out.opnd.tag]) killed_beats_presented++;
    beat_waiting = in.opnd_ready !== 1'b1;
    waiting_beat = out.opnd;
    waiting_beat_instr = beats[0].instr;
  endfunction

  // Apply the transfers and notices of the cycle; effects show from the next cycle
  function void update(issue_in_t in, issue_out_t out, ref issue_write_t writes[NUM_FUS]);
    // Steps taken
    for (int f = 0; f < NUM_FUS; f++)
      if (cand[f] != null && in.step_ready[f] === 1'b1) begin
        cand[f].take_cycle.push_back(cycle);
        cand[f].accept++;
        cand[f].refresh_reads();
        steps_taken++;
      end

    // Operand read and beat taken
    if (read_job != null) begin
      issue_read_t read;
      read.instr = read_job;
      read.reg_num = read_reg;
      read.cycle = cycle;
      read.data = rf.value[read.reg_num];
      if (read_job.free_cycle >= cycle && rf.writer[read.reg_num] != null
          && rf.writer[read.reg_num].order > read_job.order && read_job.kill_cycle > cycle)
        sb.fail($sformatf("read of v%0d for %s returns the value that younger %s wrote in cycle %0d",
                          read.reg_num, read_job.name(), rf.writer[read.reg_num].name(), rf.write_cycle[read.reg_num]));
      read_job.next_read++;
      beats.push_back(read);
      watch.push_back(read);
      entries.push_back(read);
      reads++;
      read_cycle = cycle;
    end
    if (out.opnd_valid === 1'b1 && in.opnd_ready === 1'b1 && beats.size() > 0) begin
      free_taken(beats.pop_front());
      beats_taken++;
    end

    // Completion reports
    for (int f = 0; f < NUM_FUS; f++)
      if (in.cpl_valid[f]) report(f, in.cpl[f], in.kill_valid && in.kill_mask[in.cpl[f].tag]);

    // Register file writes of this cycle
    for (int f = 0; f < NUM_FUS; f++)
      if (writes[f].valid && !writes[f].phantom)
        for (int r = 0; r < NUM_REGS; r++) if (writes[f].regs[r]) write_reg(r, writes[f].instr);

    // Notices
    if (in.ret_valid) retire(in.ret);
    if (in.kill_valid) kill(in.kill_mask);
    stops(in);

    // Dispatch stage: the previous dispatch joins or replaces
    foreach (instrs[i]) begin
      issue_instr instr = instrs[i];
      if (instr.dispatch_cycle == cycle - 1 && !instr.dead(cycle + 1)) join_instr(instr);
    end
    prune();
  endfunction

  function void dispatch(issue_instr instr);
    instrs.push_back(instr);
    if (instr.reads.size() > 0) jobs.push_back(instr);

    // A kill in the dispatch stage leaves the shape error open either way
    if (!instr.well_formed) allowed_errors[IERR_SHAPE] = 1'b1;
  endfunction

  // The staged instruction joins at the end of the cycle after its dispatch
  function void join_instr(issue_instr instr);
    int outstanding = 0;
    foreach (instrs[i]) begin
      issue_instr old = instrs[i];
      if (old != instr && old.tag == instr.tag && old.order < instr.order && !old.dead(cycle + 1)) begin
        expect_error(IERR_REPLACE, $sformatf("%s replaces %s, which got no retire record", instr.name(), old.name()));
        old.drop_cycle = cycle;
        notice_cycle = cycle;
        coverage.event_cg.sample(issue_coverage::EVENT_REPLACE_UNRETIRED);
      end else if (old != instr && old.tag == instr.tag && old.order < instr.order && old.free_cycle == cycle)
        coverage.event_cg.sample(issue_coverage::EVENT_REPLACE);
    end
    if (!instr.well_formed)
      expect_error(IERR_SHAPE, $sformatf("%s has a shape that is not well-formed: %s", instr.name(), instr.shape_text()),
                   instr.dispatch_cycle);
    if (instr.malformed && instr.groups > 0) coverage.event_cg.sample(issue_coverage::EVENT_MALFORMED);
    if (instr.reads.size() > 0) begin
      foreach (jobs[i])
        if (jobs[i] != instr && !jobs[i].overflow && jobs[i].next_read < jobs[i].reads.size()
            && jobs[i].kill_cycle > cycle && jobs[i].drop_cycle > cycle && !jobs[i].reset_lost)
          outstanding++;
      if (outstanding >= JOB_DEPTH) begin
        instr.overflow = 1'b1;
        expect_error(IERR_JOB_OVERFLOW, $sformatf("%s finds %0d instructions with reads owed", instr.name(), outstanding),
                     instr.dispatch_cycle);
      end
    end
    instr.joined = 1'b1;
  endfunction

  // A report in its tag's broadcast cycle loses to the kill
  function void report(int f, complete_t cpl, bit killed_now);
    issue_instr instr = find(cpl.tag, cycle);
    int r;
    if (instr == null) begin
      if (!drain_open(cycle))
        expect_error(IERR_CPL_FREE, $sformatf("FU %0d reports (%0d,%0d) for tag %0d, which has no instruction", f,
                                              cpl.group, cpl.field, cpl.tag));
      return;
    end
    if (killed_now || instr.dst.kind == DST_NONE) return;
    if (instr.dst.kind == DST_STEP) r = int'(issue_instr::wrap_reg(instr.dst.base, (int'(cpl.field) << instr.dst.count) + int'(cpl.group)));
    else r = int'(cpl.group) == 0 ? int'(instr.dst.base) : -1;
    if (r < 0 || !instr.write_left[r]) begin
      if (r >= 0 && instr.malformed_write[r]) return;
      expect_error(IERR_CPL_REG, $sformatf("FU %0d reports (%0d,%0d) of %s, whose W holds %s", f, cpl.group, cpl.field,
                                           instr.name(), regs_text(instr.write_left)));
      return;
    end
    instr.write_left[r] = 1'b0;
  endfunction

  // A write of a register, checked against every read made before it
  function void write_reg(int r, issue_instr writer);
    foreach (watch[i])
      if (int'(watch[i].reg_num) == r && watch[i].instr.order > writer.order && watch[i].cycle <= cycle
          && watch[i].instr.free_cycle >= watch[i].cycle && watch[i].instr.kill_cycle > watch[i].cycle)
        sb.fail($sformatf("read of v%0d for %s in cycle %0d came before older %s wrote it in cycle %0d", r,
                          watch[i].instr.name(), watch[i].cycle, writer.name(), cycle));
    rf.write(r, writer, cycle);
  endfunction

  function void retire(retire_t ret);
    foreach (instrs[i])
      if (instrs[i].tag == ret.tag && instrs[i].stag == ret.stag && !instrs[i].dead(cycle)
          && instrs[i].dispatch_cycle < cycle) begin
        instrs[i].free_cycle = cycle;
        if (instrs[i].accept < instrs[i].end_step)
          sb.fail($sformatf("model: retire record for %s with %0d steps left", instrs[i].name(),
                            instrs[i].end_step - instrs[i].accept));
        notice_cycle = cycle;
        return;
      end
    if (!strays_allowed)
      sb.fail($sformatf("model: retire record for tag %0d stag %0d matches no instruction", ret.tag, ret.stag));
  endfunction

  function void kill(logic [NUM_ENTRIES-1:0] mask);
    last_broadcast = cycle;
    notice_cycle = cycle;
    for (int tag = 0; tag < NUM_ENTRIES; tag++)
      if (mask[tag]) begin
        issue_instr instr = find(vcu_tag_t'(tag), cycle, 1'b1);
        if (instr != null) instr.kill_cycle = cycle;
        else if (!strays_allowed) sb.fail($sformatf("model: kill of tag %0d, which has no instruction", tag));

        // A record of another scalar tag frees nothing, so the broadcast also names the old
        // instruction of a staged tag unless this cycle's record freed it
        foreach (instrs[i])
          if (instrs[i] != instr && instrs[i].tag == tag && instrs[i].joined && !instrs[i].dead(cycle)
              && instrs[i].free_cycle != cycle)
            instrs[i].kill_cycle = cycle;
      end
  endfunction

  // Trap, trim and interrupt stops; the lower stop wins
  function void stops(issue_in_t in);
    issue_instr instr;
    if (in.ans_event_valid && (in.ans_event.kind == ANS_TRAP || in.ans_event.kind == ANS_TRIM)) begin
      instr = find(in.ans_event.tag, cycle);
      if (instr != null)
        apply_stop(instr, in.ans_event.kind == ANS_TRAP ? int'(in.ans_event.vstart) : int'(in.ans_event.vl),
                   in.ans_event.kind == ANS_TRAP ? STOP_TRAP : STOP_TRIM);
    end
    if (in.irq_accept_valid && !in.irq_accept.after && !in.irq_accept.idle) begin
      instr = find(in.irq_accept.tag, cycle);
      if (instr != null) apply_stop(instr, int'(in.irq_accept.vstart), STOP_IRQ);
    end
  endfunction

  function void apply_stop(issue_instr instr, int elem, issue_stop_e kind);
    int last = instr.steps_below(elem);
    reg_mask_t kept = '0;
    notice_cycle = cycle;
    if (instr.kill_cycle > cycle) coverage.sample_stop(instr, elem, last, kind);
    if (elem < instr.stop_elem) instr.stop_elem = elem;
    instr.stop_cycle = cycle;
    if (last >= instr.end_step) return;
    stop_drops += instr.end_step - max2(last, instr.accept);
    instr.end_step = last;
    for (int i = 0; i < last; i++) kept |= instr.steps[i].write_regs;
    instr.write_left &= kept;
    instr.refresh_reads();
  endfunction

  // Free the entry of a beat taken by the MAU
  function void free_taken(issue_read_t taken);
    foreach (entries[i])
      if (entries[i].instr == taken.instr && entries[i].cycle == taken.cycle) begin
        entries.delete(i);
        return;
      end
  endfunction

  // Free the entries of discarded beats with no owed beat ahead of them. A beat counts as discarded
  // from the cycle after its kill or drop, as in the pruning of the owed beats.
  function void free_discarded();
    bit owed_ahead = 1'b0;
    int i = 0;
    while (i < entries.size()) begin
      issue_instr instr = entries[i].instr;
      if (instr.reset_lost || min2(instr.kill_cycle, instr.drop_cycle) < cycle) begin
        if (!owed_ahead) begin
          entries.delete(i);
          continue;
        end
      end else owed_ahead = 1'b1;
      i++;
    end
  endfunction

  // Forget what no check needs any more
  function void prune();
    for (int i = instrs.size() - 1; i >= 0; i--)
      if (instrs[i].dead(cycle - 8)) instrs.delete(i);
    for (int i = jobs.size() - 1; i >= 0; i--) begin
      issue_instr job = jobs[i];
      if (job.reset_lost || job.overflow || job.kill_cycle < cycle || job.drop_cycle < cycle
          || job.next_read >= job.reads.size())
        jobs.delete(i);
    end
    for (int i = beats.size() - 1; i >= 0; i--)
      if (min2(beats[i].instr.kill_cycle, beats[i].instr.drop_cycle) < cycle || beats[i].instr.reset_lost) begin
        beats.delete(i);
        beats_dropped++;
      end
    for (int i = watch.size() - 1; i >= 0; i--)
      if (watch[i].instr.gone_cycle() < cycle) watch.delete(i);
    free_discarded();
  endfunction

  // Instructions that still owe steps, for the drain at the end
  function int steps_left();
    int left = 0;
    foreach (instrs[i]) if (!instrs[i].dead(cycle + 1)) left += instrs[i].end_step - min2(instrs[i].accept, instrs[i].end_step);
    return left;
  endfunction
endclass
