// Lane issue environment

class issue_env;
  issue_knobs knobs;
  issue_source source;
  issue_rf_model rf;
  issue_mau_model mau;
  issue_scoreboard sb;
  issue_ref_model refm;
  issue_fu_model fus[NUM_FUS];
  issue_vcu_model vcu;
  issue_test test;
  issue_coverage coverage;

  int cycle;
  event cycle_done;
  int reset_left;
  bit reset_done;
  bit in_reset;
  bit stop;
  int last_progress;
  int quiet_needed = 20;
  int quiet;
  bit trace;
  int resets;
  int first_cycle_dispatches;
  logic [ISSUE_ERR_W-1:0] seen_errors;
  logic [ISSUE_ERR_W-1:0] late_errors;
  issue_write_t writes[NUM_FUS];
  bit read_data_due;
  logic [VLEN-1:0] read_data;

  function new(issue_test test);
    this.test = test;
    knobs = new();
    if (!knobs.randomize()) $fatal(1, "knob randomization failed");
    source = new(knobs);
    rf = new();
    mau = new();
    sb = new();
    refm = new(rf);
    refm.sb = sb;
    vcu = new(knobs);
    for (int f = 0; f < NUM_FUS; f++) begin
      fus[f] = new(f, knobs);
      vcu.fus[f] = fus[f];
    end

    // Build the cover points without moving the random state, so every test keeps its stimulus
    begin
      string state = process::self().get_randstate();
      coverage = new();
      process::self().set_randstate(state);
    end
    refm.coverage = coverage;
    trace = $test$plusargs("TRACE");
    test.configure(this);
    apply_knobs();
    sb.max_errors = knobs.max_errors;
    void'($value$plusargs("MAX_ERRORS=%d", sb.max_errors));
    reset_left = knobs.reset_cycles;
    $display("test %s, knobs: %s", test.name, knobs.describe());
  endfunction

  function void apply_knobs();
    mau.ready_pct = knobs.opnd_ready_pct;
  endfunction

  // Every FU and the operand port ready, short latency, no gaps
  function void fast_ports();
    knobs.dispatch_gap_pct = 0;
    knobs.retire_pct = 100;
    knobs.fu_ready_pct = 100;
    knobs.opnd_ready_pct = 100;
    knobs.latency_min = 1;
    knobs.latency_max = 2;
    knobs.spread();
    apply_knobs();
  endfunction

  function void assert_reset(int cycles);
    reset_left = cycles;
  endfunction

  function bit busy();
    if (reset_left > 0) return 1'b1;
    if (knobs.random_traffic && source_left()) return 1'b1;
    foreach (fus[f]) if (!fus[f].idle()) return 1'b1;
    return !vcu.idle() || !refm.idle();
  endfunction

  function bit source_left();
    return vcu.generated < knobs.num_instrs;
  endfunction

  function bit idle();
    return !busy() && quiet >= quiet_needed;
  endfunction

  task wait_cycles(int n);
    repeat (n) @(cycle_done);
  endtask

  task wait_idle();
    while (!idle()) @(cycle_done);
  endtask

  task wait_reset_done();
    while (!reset_done) @(cycle_done);
  endtask

  task wait_dispatched(issue_instr instr);
    while (instr.dispatch_cycle == NEVER) @(cycle_done);
  endtask

  task wait_done(issue_instr instr);
    while (instr.retire_cycle == NEVER && instr.vcu_kill_cycle == NEVER && !instr.forgotten && !instr.reset_lost)
      @(cycle_done);
  endtask

  function issue_instr send(issue_instr instr);
    if (instr.steps.size() == 0 && instr.evl > instr.vstart) instr.build();
    vcu.add(instr);
    return instr;
  endfunction

  // Drive this cycle's inputs
  function void drive(ref issue_in_t in);
    in = random_issue_in_t();
    in.test_en = 1'b0;
    vcu.cycle = cycle;
    sb.cycle = cycle;
    foreach (writes[f]) writes[f] = '{valid: 1'b0, instr: null, regs: '0, phantom: 1'b0};
    if (read_data_due) in.rf_read_data = read_data;
    read_data_due = 1'b0;
    if (reset_left > 0) begin
      in.rst_n = 1'b0;
      reset_left--;
      vcu.reset();
      foreach (fus[f]) fus[f].reset();
      return;
    end
    in.rst_n = 1'b1;
    in.disp_valid = 1'b0;
    in.cpl_valid = '0;
    in.kill_valid = 1'b0;
    in.ans_event_valid = 1'b0;
    in.irq_accept_valid = 1'b0;
    in.ret_valid = 1'b0;

    // Random stream keeps a few instructions queued
    while (knobs.random_traffic && source_left() && vcu.queue.size() < 4) begin
      issue_instr instr = knobs.odd_pct > 0 && chance(knobs.odd_pct) ? source.make_odd() : source.make_random();
      vcu.add(instr);
      vcu.generated++;
    end
    vcu.drive(in, cycle);
    for (int f = 0; f < NUM_FUS; f++) writes[f] = fus[f].drive(in, cycle);
    in.opnd_ready = mau.ready();
    test.drive(this, in);
  endfunction

  // Check the cycle and let every model see it
  function void observe(issue_in_t in, issue_out_t out);
    bit activity = 1'b0;
    refm.cycle = cycle;
    if (trace) print(in, out);
    if (in.rst_n !== 1'b1) begin
      if (reset_done && !in_reset) begin
        resets++;
        $display("cycle %0d: reset with %0d instructions in the VCU", cycle, vcu.entries.size());
      end
      if (out.step_valid !== '0 || out.rf_read_valid !== 1'b0 || out.opnd_valid !== 1'b0)
        sb.fail($sformatf("a valid output is high in a reset cycle: step %b read %b beat %b", out.step_valid,
                          out.rf_read_valid, out.opnd_valid));
      refm.reset();
      in_reset = 1'b1;
      seen_errors = '0;
      late_errors = '0;
      last_progress = cycle;
    end else begin
      if (!reset_done) $display("cycle %0d: out of reset", cycle);
      reset_done = 1'b1;
      if (in_reset && in.disp_valid) first_cycle_dispatches++;
      in_reset = 1'b0;

      // Outputs must be known out of reset
      if ($isunknown({out.step_valid, out.rf_read_valid, out.opnd_valid, out.err_status}))
        sb.fail($sformatf("a valid or error output is unknown: step %b read %b beat %b err %b", out.step_valid,
                          out.rf_read_valid, out.opnd_valid, out.err_status));

      // Check the ports, then apply the cycle
      refm.check(in, out);
      refm.update(in, out, writes);
      begin
        int takes = 0;
        for (int f = 0; f < NUM_FUS; f++)
          if (refm.cand[f] != null && in.step_ready[f] === 1'b1) begin
            fus[f].take(refm.cand[f], refm.cand[f].accept - 1, cycle);
            coverage.step_taken(refm.cand[f]);
            activity = 1'b1;
            takes++;
          end
        if (takes == NUM_FUS) coverage.event_cg.sample(issue_coverage::EVENT_ALL_FIVE);
      end
      if (refm.read_job != null) begin
        read_data_due = 1'b1;
        read_data = refm.beats[refm.beats.size() - 1].data;
        activity = 1'b1;
      end
      if (in.disp_valid) begin
        issue_instr instr = vcu.last_dispatched;
        if (instr == null || instr.dispatch_cycle != cycle) sb.fail("model: dispatch without its instruction");
        else begin
          if (in.disp !== instr.payload()) sb.fail("model: dispatch payload differs from its instruction");
          refm.dispatch(instr);
          coverage.dispatched(instr);
        end
        activity = 1'b1;
      end
      if (in.cpl_valid != '0 || in.ret_valid || (out.opnd_valid && in.opnd_ready)) activity = 1'b1;
      if (activity) last_progress = cycle;
      sample_notices(in);
      check_errors(out);
    end
    test.observe(this, in, out);
    quiet = (busy() || activity) ? 0 : quiet + 1;

    // Progress and watchdog
    if (knobs.progress_every > 0 && cycle % knobs.progress_every == 0 && cycle > 0)
      $display("cycle %0d: %0d dispatched, %0d retired, %0d killed, %0d steps, %0d beats, errors %0d", cycle,
               vcu.dispatched, vcu.retirements, vcu.killed_instrs, refm.steps_taken, refm.beats_taken, sb.errors);
    if (cycle >= knobs.max_cycles) watchdog($sformatf("cycle limit %0d reached", knobs.max_cycles));
    if (busy() && cycle - last_progress > knobs.stall_cycles) watchdog(stall_note());
    if (sb.stop_requested) stop = 1'b1;
    cycle++;
    ->cycle_done;
  endfunction

  static function string err_name(int b);
    issue_err_bit_e bit_index = issue_err_bit_e'(b);
    return bit_index.name();
  endfunction

  // Error bits only where the traffic calls for them, each within 3 cycles
  function void check_errors(issue_out_t out);
    logic [ISSUE_ERR_W-1:0] unexpected = out.err_status & ~(refm.expected_errors | refm.allowed_errors);
    if ((unexpected & ~seen_errors) != '0) begin
      for (int b = 0; b < ISSUE_ERR_W; b++)
        if (unexpected[b] && !seen_errors[b])
          sb.fail($sformatf("error bit %s set, which nothing in the traffic calls for", err_name(b)));
    end
    for (int b = 0; b < ISSUE_ERR_W; b++) begin
      if (out.err_status[b] === 1'b1 && !seen_errors[b]) begin
        coverage.error_cg.sample(issue_err_bit_e'(b));
        $display("cycle %0d: error bit %s set", cycle, err_name(b));
      end
      if (seen_errors[b] && out.err_status[b] !== 1'b1)
        sb.fail($sformatf("sticky error bit %s fell without a reset", err_name(b)));
      if (refm.expected_errors[b] && out.err_status[b] !== 1'b1 && !late_errors[b]
          && cycle > refm.expected_cycle[b] + 3) begin
        late_errors[b] = 1'b1;
        sb.fail($sformatf("error bit %s not set by 3 cycles after cycle %0d", err_name(b),
                          refm.expected_cycle[b]));
      end
    end
    seen_errors |= out.err_status;
  endfunction

  function void sample_notices(issue_in_t in);
    if (in.kill_valid) begin
      bit staged = 1'b0;
      foreach (refm.instrs[i])
        if (refm.instrs[i].kill_cycle == cycle && refm.instrs[i].dispatch_cycle == cycle - 1) staged = 1'b1;
      coverage.notice_cg.sample(staged ? issue_coverage::NOTICE_KILL_STAGED : issue_coverage::NOTICE_KILL);
    end
    if (in.ans_event_valid)
      coverage.notice_cg.sample(in.ans_event.kind == ANS_TRIM ? issue_coverage::NOTICE_TRIM : issue_coverage::NOTICE_TRAP);
    if (in.irq_accept_valid)
      coverage.notice_cg.sample(in.irq_accept.idle ? issue_coverage::NOTICE_IRQ_IDLE :
                                in.irq_accept.after ? issue_coverage::NOTICE_IRQ_AFTER :
                                vcu.irq_this_cycle && vcu.irq_kind == STOP_IRQ_HEAD ? issue_coverage::NOTICE_IRQ_HEAD :
                                issue_coverage::NOTICE_IRQ_STOP);
    if (in.ret_valid) begin
      coverage.notice_cg.sample(issue_coverage::NOTICE_RETIRE);
      if (vcu.last_dispatched != null && vcu.last_dispatched.dispatch_cycle == cycle - 1
          && vcu.last_dispatched.tag == in.ret.tag)
        coverage.notice_cg.sample(issue_coverage::NOTICE_REDISPATCH);
    end
    for (int f = 0; f < NUM_FUS; f++) begin
      issue_instr instr = refm.next_of(f, cycle);
      bit raw;
      bit waw;
      bit war;
      if (instr == null || instr.accept >= instr.end_step) continue;
      void'(refm.holds(instr, instr.accept, raw, waw, war));
      if (raw) coverage.held(issue_coverage::HOLD_RAW, f);
      if (waw) coverage.held(issue_coverage::HOLD_WAW, f);
      if (war) coverage.held(issue_coverage::HOLD_WAR, f);
    end
  endfunction

  function string stall_note();
    string note = $sformatf("nothing moved for %0d cycles, %0d instructions in the VCU, %0d steps owed",
                            knobs.stall_cycles, vcu.entries.size(), refm.steps_left());
    if (vcu.entries.size() > 0) begin
      issue_instr head = vcu.entries[0];
      note = {note, $sformatf(", head %s taken %0d of %0d, reports %0d, %s", head.name(), head.accept,
                              head.end_step, head.reports, refm.fate(head))};
    end
    foreach (refm.jobs[i])
      if (refm.jobs[i].next_read < refm.jobs[i].reads.size()) begin
        note = {note, $sformatf(", reads owed by %s (%0d of %0d made)", refm.jobs[i].name(), refm.jobs[i].next_read,
                                refm.jobs[i].reads.size())};
        break;
      end
    return note;
  endfunction

  function void watchdog(string why);
    $display("summary: errors %0d", sb.errors);
    $fatal(1, "TEST FAILED: watchdog, %s", why);
  endfunction

  // Verdict after the drain
  function bit finish();
    if (!stop) begin
      foreach (vcu.all[i]) begin
        issue_instr instr = vcu.all[i];
        if (instr.dispatch_cycle == NEVER && !instr.reset_lost && vcu.queue.size() == 0)
          sb.fail($sformatf("%s never dispatched", instr.name()));
      end
      if (refm.steps_left() > 0) sb.fail($sformatf("%0d steps never issued", refm.steps_left()));
      foreach (refm.beats[i])
        if (refm.beats[i].instr.kill_cycle == NEVER && refm.beats[i].instr.drop_cycle == NEVER)
          sb.fail($sformatf("beat of v%0d for %s never sent", refm.beats[i].reg_num, refm.beats[i].instr.name()));
      for (int b = 0; b < ISSUE_ERR_W; b++)
        if (refm.expected_errors[b] && !seen_errors[b])
          sb.fail($sformatf("error bit %s never set", err_name(b)));
      test.final_check(this);
    end
    $display("stats: dispatched %0d, retired %0d, same-cycle redispatches %0d, kills %0d of %0d instructions (%0d staged), traps %0d, trims %0d, interrupts stop %0d after %0d head %0d idle %0d, stop and kill in one cycle %0d, replaces %0d, resets %0d",
             vcu.dispatched, vcu.retirements, vcu.redispatches, vcu.kills_sent, vcu.killed_instrs, vcu.staged_kills,
             vcu.traps, vcu.trims, vcu.irq_stops, vcu.irq_after, vcu.irq_head, vcu.irq_idle, vcu.stop_kill_meets,
             vcu.replaces, resets);
    $display("stats: worst dispatch to first step %0d cycles, longest wait of an owed read with no hold and buffer room %0d cycles",
             refm.worst_first_step, refm.worst_read_wait);
    $display("stats: steps taken %0d, dropped by stops %0d, holds seen raw %0d waw %0d war %0d, reads %0d, beats %0d taken %0d dropped, register writes %0d",
             refm.steps_taken, refm.stop_drops, refm.held_raw, refm.held_waw, refm.held_war, refm.reads,
             refm.beats_taken, refm.beats_dropped, rf.writes);
    $display("stats: FU takes %0d/%0d/%0d/%0d/%0d, reports %0d/%0d/%0d/%0d/%0d, stale reports in drain windows %0d, out-of-order reports %0d",
             fus[0].takes, fus[1].takes, fus[2].takes, fus[3].takes, fus[4].takes, fus[0].reports, fus[1].reports,
             fus[2].reports, fus[3].reports, fus[4].reports,
             fus[0].phantoms + fus[1].phantoms + fus[2].phantoms + fus[3].phantoms + fus[4].phantoms,
             fus[0].out_of_order + fus[1].out_of_order + fus[2].out_of_order + fus[3].out_of_order + fus[4].out_of_order);
    return sb.verdict();
  endfunction

  // One line per cycle with every transfer
  function void print(issue_in_t in, issue_out_t out);
    string line = "";
    if (in.rst_n !== 1'b1) line = " reset";
    if (in.disp_valid)
      line = {line, $sformatf(" disp tag %0d %s", in.disp.tag,
                              vcu.last_dispatched == null ? "" : {vcu.last_dispatched.name(), ": ", vcu.last_dispatched.shape_text()})};
    for (int f = 0; f < NUM_FUS; f++) begin
      if (out.step_valid[f])
        line = {line, $sformatf(" s%0d:%0d(%0d,%0d)%s", f, out.step[f].tag, out.step[f].group, out.step[f].field,
                                in.step_ready[f] ? "+" : "-")};
      if (in.cpl_valid[f]) line = {line, $sformatf(" c%0d:%0d(%0d,%0d)", f, in.cpl[f].tag, in.cpl[f].group, in.cpl[f].field)};
    end
    if (out.rf_read_valid) line = {line, $sformatf(" rd v%0d", out.rf_read_reg)};
    if (out.opnd_valid) line = {line, $sformatf(" beat %0d%s", out.opnd.tag, in.opnd_ready ? "+" : "-")};
    if (in.kill_valid) line = {line, $sformatf(" kill %b", in.kill_mask)};
    if (in.ans_event_valid)
      line = {line, $sformatf(" %s tag %0d at %0d", in.ans_event.kind.name(), in.ans_event.tag,
                              in.ans_event.kind == ANS_TRIM ? int'(in.ans_event.vl) : int'(in.ans_event.vstart))};
    if (in.irq_accept_valid)
      line = {line, $sformatf(" irq tag %0d at %0d%s%s", in.irq_accept.tag, in.irq_accept.vstart,
                              in.irq_accept.after ? " after" : "", in.irq_accept.idle ? " idle" : "")};
    if (in.ret_valid) line = {line, $sformatf(" ret %0d/%0d", in.ret.tag, in.ret.stag)};
    if (out.err_status != '0) line = {line, $sformatf(" err %b", out.err_status)};
    if (line != "") $display("%0d:%s", cycle, line);
  endfunction
endclass
