// Environment: models, reference model and cycle loop

class avc_env;
  avc_knobs knobs;
  avc_scoreboard sb;
  avc_trap_model model;
  avc_scalar_model scalar;
  avc_fu_model fu[NUM_FUS];
  avc_lsu_model lsu;
  avc_ce_model ce;
  avc_monitor monitor;
  avc_coverage coverage;
  avc_test test;

  int cycle;
  event cycle_done;
  int reset_left;
  bit reset_done;
  bit in_reset;
  int dispatch_count;
  bit stop;
  int last_progress;
  int progress_retired;

  function new(avc_test test);
    this.test = test;
    knobs = new();
    if (!knobs.randomize()) $fatal(1, "knob randomization failed");
    sb = new();
    model = new(sb);
    scalar = new(knobs, sb);
    for (int i = 0; i < NUM_FUS; i++) fu[i] = new(op_class_e'(i), knobs);
    lsu = new(knobs);
    ce = new(knobs);
    monitor = new();
    coverage = new();
    test.configure(this);
    sb.max_errors = knobs.max_errors;
    reset_left = knobs.reset_cycles;
    $display("test %s, knobs: %s", test.name, knobs.describe());
  endfunction

  function void assert_reset(int cycles);
    reset_left = cycles;
  endfunction

  function bit idle();
    if (reset_left > 0) return 1'b0;
    if (knobs.random_traffic && scalar.generated < knobs.num_instrs) return 1'b0;
    if (!scalar.idle() || model.size() != 0 || !lsu.idle()) return 1'b0;
    foreach (fu[i]) if (!fu[i].idle()) return 1'b0;
    return 1'b1;
  endfunction

  task wait_cycles(int n);
    repeat (n) @(cycle_done);
  endtask

  task wait_idle();
    while (!idle()) @(cycle_done);
  endtask

  // Wait up to n cycles, ending early once idle
  task wait_cycles_or_idle(int n);
    for (int i = 0; i < n && !idle(); i++) @(cycle_done);
  endtask

  task wait_reset_done();
    while (!reset_done) @(cycle_done);
  endtask

  task wait_dispatched(avc_instr instr);
    while (!instr.dispatched && !instr.discarded) @(cycle_done);
  endtask

  task wait_retired(avc_instr instr);
    while (!instr.retired && !instr.discarded) @(cycle_done);
  endtask

  task run_random();
    wait_idle();
  endtask

  // Inputs for this cycle; reset cycles get random inputs
  function void drive(ref avc_in_t in);
    in = random_avc_in_t();
    in.test_en = 1'b0;
    in.flush_valid = 1'b0;
    in.irq_pending = 1'b0;
    in.wake_valid = 1'b0;
    scalar.cycle = cycle;
    lsu.cycle = cycle;
    foreach (fu[i]) fu[i].cycle = cycle;
    if (reset_left > 0) begin
      in.rst_n = 1'b0;
      in.irq_pending = scalar.irq_level;
      reset_left--;
      if (reset_left == 0 && knobs.dispatch_after_reset) scalar.force_dispatch = 1'b1;
    end else begin
      in.rst_n = 1'b1;
      scalar.drive(in);
      foreach (fu[i]) fu[i].drive(in);
      lsu.drive(in);
      test.drive(this, in);
    end
    ce.drive(in);
  endfunction

  // Check the cycle and let every model see it
  function void observe(avc_in_t in, avc_out_t out);
    avc_instr accepted;
    accepted = (in.rst_n === 1'b1 && in.disp_valid === 1'b1 && out.disp_ready === 1'b1) ?
        scalar.current : null;
    if (accepted != null) begin
      accepted.seq = dispatch_count++;
      accepted.dispatched = 1'b1;
      accepted.tag = out.disp_tag;
      accepted.disp_cycle = cycle;
    end
    monitor.sample(cycle, in, out);
    model.step(cycle, in, out, accepted);
    coverage.sample(this, in, out, accepted);

    if (in.rst_n !== 1'b1) begin
      scalar.reset();
      foreach (fu[i]) fu[i].reset();
      lsu.reset();
      if (reset_done && !in_reset) sb.resets++;
      in_reset = 1'b1;
      last_progress = cycle;
    end else begin
      reset_done = 1'b1;
      in_reset = 1'b0;
      scalar.observe(in, out);
      foreach (fu[i]) fu[i].observe(in, out);
      if (accepted != null) begin
        fu[int'(accepted.op_class)].accept(accepted, cycle);
        if (accepted.is_memory()) lsu.accept(accepted, cycle);
      end
      scalar.squash(in, out);
      foreach (fu[i]) fu[i].squash(out);
      lsu.squash(out);
      if (out.ret_valid === 1'b1 || model.size() == 0) last_progress = cycle;
    end
    ce.observe(out);
    test.observe(this, in, out);

    // Progress and watchdog
    if (knobs.progress_every > 0 && cycle % knobs.progress_every == 0 && cycle > 0)
      $display("cycle %0d: in flight %0d, %s, errors %0d", cycle, model.size(), sb.counts(), sb.errors);
    if (cycle >= knobs.max_cycles) watchdog($sformatf("cycle limit %0d reached", knobs.max_cycles));
    if (cycle - last_progress > knobs.stall_cycles)
      watchdog($sformatf("no retirement for %0d cycles with %0d entries in flight, head %s",
                         knobs.stall_cycles, model.size(),
                         model.size() > 0 ? model.table_q[0].name() : "none"));
    if (sb.stop_requested) stop = 1'b1;
    cycle++;
    ->cycle_done;
  endfunction

  function void watchdog(string why);
    $display("summary: %s errors %0d", sb.counts(), sb.errors);
    $fatal(1, "TEST FAILED: watchdog, %s", why);
  endfunction

  // Verdict after the drain
  function bit finish();
    string failure = "";
    if (!stop) model.flush();
    if (!stop) begin
      if (model.size() != 0) failure = $sformatf("%0d entries never retired", model.size());
      if (sb.dispatched != sb.retired + sb.discarded + sb.squashed)
        failure = $sformatf("dispatched %0d but retired %0d, discarded %0d and squashed %0d", sb.dispatched,
                            sb.retired, sb.discarded, sb.squashed);
      test.final_check(this);
    end
    $display("stats: full-table cycles %0d, dispatch on retire %0d, longest cleared-to-answer wait %0d, longest release wait %0d, queries answered %0d",
             model.full_cycles, model.dispatch_on_retire, model.max_mem_answer_wait, model.max_release_wait,
             scalar.queries_done);
    monitor.report();
    $display("stats: %s", model.trap_counts());
    $display("stats: %s, scalar raises %0d drops %0d accepts %0d resumed %0d", model.irq_counts(),
             scalar.irq_raises, scalar.irq_drops, scalar.irq_accepts, scalar.irq_resumed);
    $display("stats: scalar branches %0d flushes %0d refetched %0d resumed %0d (past vl %0d) wake hints %0d, LSU fault plans %0d fault reports %0d junk %0d",
             scalar.branches, scalar.flushes, scalar.refetched, scalar.resumed, scalar.resumed_past_vl, scalar.hints_sent,
             lsu.fault_plans, lsu.fault_reports, lsu.junk_sent);
    if (model.release_wait_note != "")
      $display("stats: longest release wait for %s", model.release_wait_note);
    foreach (fu[i])
      $display("stats: FU %0d busy %0d cycles, %0d with an ungranted request", i, fu[i].busy_cycles,
               fu[i].stall_cycles);
    return sb.report(failure);
  endfunction
endclass
