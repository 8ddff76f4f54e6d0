// Job depth tests

// Shared steps of the job depth tests: reset, job shapes and the count of jobs owed
class issue_depth_test extends issue_directed_test;
  int next_dst;

  virtual function void setup(issue_env env);
    env.fast_ports();
    env.knobs.max_cycles = 1000000;
    env.knobs.progress_every = 0;
    env.knobs.max_errors = 400;
    env.knobs.stall_cycles = 6000;
    env.sb.max_printed = 60;
    more_setup(env);
  endfunction

  virtual function void more_setup(issue_env env);
  endfunction

  task restart(issue_env env);
    env.mau.hold_low = 1'b0;
    env.vcu.retire_hold_until = -1;
    env.vcu.dispatch_off = 1'b0;
    env.assert_reset(2);
    while (env.reset_left > 0) env.wait_cycles(1);
    env.wait_cycles(1);
  endtask

  // Destinations rotate over v16..v31, away from v0 and the index registers v1..v7
  function int pick_dst(int regs);
    next_dst = (next_dst + regs) % 16;
    next_dst -= next_dst % regs;
    return 16 + next_dst;
  endfunction

  function issue_instr mask_load();
    issue_instr load = make(FU_LOAD, EEW_32, 8, 0, 1, 1'b1);
    dst(load, DST_STEP, pick_dst(1), 0, EEW_32);
    return load;
  endfunction

  // A memory instruction that owes one to four reads: v0, index registers from v1..v7, or both
  function issue_instr make_job();
    bit store = chance(40);
    int count = urange(0, 1);
    int regs = 1 << count;
    int index_base = count == 0 ? urange(1, 7) : 2 * urange(1, 3);
    bit masked = chance(50);
    issue_instr instr;
    if (chance(30)) return mask_load();
    instr = make(store ? FU_STORE : FU_LOAD, EEW_8, urange((regs - 1) * 32 + 1, regs * 32), 0, 1, masked);
    if (store) src(instr, 0, SRC_STEP, pick_dst(regs), count, EEW_8);
    else dst(instr, DST_STEP, pick_dst(regs), count, EEW_8);
    src(instr, store ? 1 : 0, SRC_INDEX, index_base, count, EEW_8);
    return instr;
  endfunction

  function issue_instr make_alu();
    issue_instr instr = make(FU_ALU, EEW_32, 8);
    dst(instr, DST_STEP, pick_dst(1), 0, EEW_32);
    src(instr, 0, SRC_STEP, pick_dst(1), 0, EEW_32);
    return instr;
  endfunction

  static function bit owes(issue_instr job);
    return !job.reset_lost && !job.overflow && job.kill_cycle == NEVER && job.drop_cycle == NEVER
        && job.next_read < job.reads.size();
  endfunction

  // Jobs owed as the model counts them against JOB_DEPTH
  function int live_jobs(issue_env env, issue_instr except = null);
    int count = 0;
    foreach (env.refm.jobs[i]) count += int'(env.refm.jobs[i] != except && owes(env.refm.jobs[i]));
    return count;
  endfunction

  static function bit done(issue_instr instr);
    return instr.retire_cycle < NEVER || instr.vcu_kill_cycle < NEVER || instr.forgotten || instr.reset_lost;
  endfunction

  // Wait until every instruction is done and every read and beat is through; the limit only
  // keeps a stuck round from reaching the cycle watchdog
  task automatic settle(issue_env env, issue_instr instrs[$], int limit, output bit ok);
    ok = 1'b0;
    for (int waited = 0; waited < limit; waited++) begin
      bit all_done = env.refm.jobs.size() == 0 && env.refm.beats.size() == 0 && env.vcu.queue.size() == 0;
      foreach (instrs[i]) if (!done(instrs[i])) all_done = 1'b0;
      if (all_done) begin
        ok = 1'b1;
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // Every job that was not dropped made every read
  function void check_reads(issue_env env, string round, issue_instr jobs[$], bit overflow_allowed = 1'b0);
    foreach (jobs[i]) begin
      issue_instr job = jobs[i];
      if (job.drop_cycle < NEVER || job.kill_cycle < NEVER || job.reset_lost) continue;
      if (job.overflow) begin
        env.sb.check(overflow_allowed, $sformatf("%s: %s found the job depth full", round, job.name()));
        continue;
      end
      env.sb.check(job.next_read == job.reads.size(),
                   $sformatf("%s: %s made %0d of its %0d reads", round, job.name(), job.next_read, job.reads.size()));
    end
  endfunction
endclass

// JOB_DEPTH jobs owed behind a held port and a full beat buffer. The port takes one beat, so the
// oldest job makes its last read, and a new job joins in that cycle, one cycle later or earlier.
class issue_depth_last_read_test extends issue_depth_test;
  `issue_register_test(issue_depth_last_read_test, "depth_last_read")

  localparam int FIRST_OFFSET = -3;
  localparam int LAST_OFFSET = 4;

  int release_at = NEVER;
  issue_instr head;
  issue_instr newcomer;
  int last_read_at;
  int owed_at_join;
  int rounds;
  int hits[int];
  int failed_rounds;

  // Head with four reads: three fill the beat buffer and the last one waits for the port
  function issue_instr make_head();
    issue_instr load = make(FU_LOAD, EEW_8, 96, 0, 1, 1'b1);
    dst(load, DST_STEP, 8, 2, EEW_8);
    src(load, 2, SRC_INDEX, 4, 2, EEW_8);
    return load;
  endfunction

  function issue_instr make_newcomer(int variant);
    issue_instr instr;
    if (variant == 0) return mask_load();
    instr = make(FU_STORE, EEW_8, 64, 0, 1, variant == 2);
    src(instr, 0, SRC_STEP, pick_dst(2), 1, EEW_8);
    src(instr, 1, SRC_INDEX, 2, 1, EEW_8);
    return instr;
  endfunction

  virtual task run(issue_env env);
    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++)
      for (int variant = 0; variant < 3; variant++) one_round(env, offset, variant);
    restart(env);
    $display("%0d rounds, %0d failed", rounds, failed_rounds);
    foreach (hits[a]) $display("alignment %0d: %0d rounds", a, hits[a]);
    for (int a = -1; a <= 1; a++)
      env.sb.check(hits.exists(a), $sformatf("no round where the new job %s", alignment_text(a)));
  endtask

  static function string alignment_text(int alignment);
    if (alignment == 0) return "joins in the cycle of the last read";
    if (alignment > 0) return $sformatf("joins %0d cycle%s after the last read", alignment, alignment > 1 ? "s" : "");
    return $sformatf("joins %0d cycle%s before the last read", -alignment, alignment < -1 ? "s" : "");
  endfunction

  task one_round(issue_env env, int offset, int variant);
    issue_instr sent[$];
    int errors_before = env.sb.errors;
    int dispatch_at;
    int join_at;
    int alignment;
    bit want_overflow;
    bit ok;
    string round;

    restart(env);
    rounds++;
    round = $sformatf("round %0d (dispatch %0d cycles after the release, newcomer %0d)", rounds, offset, variant);

    // JOB_DEPTH jobs behind the held port; the head's first three reads fill the beat buffer
    env.mau.hold_low = 1'b1;
    head = send(env, make_head(), "head, last read waits for the port");
    sent.push_back(head);
    for (int i = 1; i < JOB_DEPTH; i++) sent.push_back(send(env, mask_load(), "owes its read"));
    wait_all(env, sent);
    env.wait_cycles(4);
    env.sb.check(head.reads.size() == 4 && head.next_read == 3,
                 $sformatf("%s: head made %0d of %0d reads with the port held", round, head.next_read, head.reads.size()));
    env.sb.check(live_jobs(env) == JOB_DEPTH, $sformatf("%s: %0d jobs owed, want %0d", round, live_jobs(env), JOB_DEPTH));

    // One beat through the port in release_at, and the new job dispatched offset cycles from it
    last_read_at = NEVER;
    owed_at_join = -1;
    release_at = env.cycle + urange(4, 12);
    dispatch_at = release_at + offset;
    join_at = dispatch_at + 1;
    env.vcu.dispatch_off = 1'b1;
    newcomer = send(env, make_newcomer(variant), "joins next to the last read");
    sent.push_back(newcomer);
    $assertoff(0, tb_issue.dut);
    while (env.cycle < dispatch_at) env.wait_cycles(1);
    env.vcu.dispatch_off = 1'b0;
    while (env.cycle <= join_at + 1 || (last_read_at == NEVER && env.cycle <= release_at + 20)) env.wait_cycles(1);
    env.sb.check(newcomer.dispatch_cycle == dispatch_at,
                 $sformatf("%s: new job dispatched in cycle %0d, want %0d", round, newcomer.dispatch_cycle, dispatch_at));
    join_at = newcomer.dispatch_cycle + 1;
    if (last_read_at == NEVER || newcomer.dispatch_cycle == NEVER) begin
      env.sb.fail($sformatf("%s: head's last read in cycle %0d and new job's dispatch in cycle %0d, both wanted within 20 cycles of the beat taken in cycle %0d",
                            round, last_read_at, newcomer.dispatch_cycle, release_at));
      failed_rounds++;
      $asserton(0, tb_issue.dut);
      return;
    end
    alignment = join_at - last_read_at;
    want_overflow = last_read_at > join_at;
    hits[alignment] = hits.exists(alignment) ? hits[alignment] + 1 : 1;
    $display("cycle %0d: %s: beat taken in %0d, last read in %0d, new job %s dispatched in %0d and %s (%0d owed): %s",
             env.cycle, round, release_at, last_read_at, newcomer.name(), newcomer.dispatch_cycle, alignment_text(alignment),
             owed_at_join, want_overflow ? "IERR_JOB_OVERFLOW wanted" : "no error wanted");
    env.sb.check(owed_at_join == JOB_DEPTH - 1 + int'(want_overflow),
                 $sformatf("%s: %0d jobs owed at the join, want %0d", round, owed_at_join,
                           JOB_DEPTH - 1 + int'(want_overflow)));
    env.sb.check(newcomer.overflow == want_overflow, $sformatf("model: %s overflow %0d", newcomer.name(), newcomer.overflow));

    // Release the port and let everything through
    env.mau.hold_low = 1'b0;
    settle(env, sent, 400, ok);
    env.sb.check(ok, $sformatf("%s: reads or beats still owed 400 cycles after the release", round));
    check_reads(env, round, sent, want_overflow);
    env.sb.check(env.seen_errors == (want_overflow ? 1 << IERR_JOB_OVERFLOW : 0),
                 $sformatf("%s: error status %b, want %b", round, env.seen_errors,
                           want_overflow ? 1 << IERR_JOB_OVERFLOW : 0));
    $asserton(0, tb_issue.dut);
    if (env.sb.errors != errors_before) begin
      failed_rounds++;
      $display("cycle %0d: %s failed", env.cycle, round);
    end
  endtask

  virtual function void drive(issue_env env, ref issue_in_t in);
    if (env.cycle == release_at) in.opnd_ready = 1'b1;
  endfunction

  // Note the cycle of the head's last read and the jobs owed when the new job joins
  virtual function void observe(issue_env env, issue_in_t in, issue_out_t out);
    if (in.rst_n !== 1'b1) return;
    if (env.cycle == release_at)
      env.sb.check(out.opnd_valid === 1'b1, $sformatf("no beat presented in the release cycle %0d", release_at));
    if (head != null && last_read_at == NEVER && head.next_read == head.reads.size()) last_read_at = env.cycle;
    if (newcomer != null && newcomer.joined && owed_at_join < 0) owed_at_join = live_jobs(env, newcomer);
  endfunction
endclass

// The same few live jobs in the middle of the job queue replaced again and again behind a held port,
// far more than JOB_DEPTH drops, while new jobs keep the count owed just under JOB_DEPTH
class issue_depth_replace_storm_test extends issue_depth_test;
  `issue_register_test(issue_depth_replace_storm_test, "depth_replace_storm")

  localparam int SLOTS = 4;
  localparam int DROPS_PER_ROUND = 3 * JOB_DEPTH;

  int rounds = 3;
  int drops;
  int job_drops;
  int most_owed;
  int least_owed = NEVER;
  int longest_hold;
  int round_holes;
  bit overflow_noted;

  virtual task run(issue_env env);
    for (int round = 0; round < rounds; round++) one_round(env, round);
    restart(env);
    $display("drops %0d, %0d of them with reads owed, jobs owed between %0d and %0d, port held up to %0d cycles",
             drops, job_drops, least_owed, most_owed, longest_hold);
    $display("longest wait of an owed read with no hold and buffer room: %0d cycles (bound %0d)",
             env.refm.worst_read_wait, issue_ref_model::LIVENESS_CYCLES);
  endtask

  task one_round(issue_env env, int round);
    issue_instr sent[$];
    issue_instr jobs[$];
    issue_instr slots[SLOTS];
    int retired = urange(JOB_DEPTH - 7, JOB_DEPTH - 5);
    int held_from;
    int round_drops = 0;
    bit ok;
    string name = $sformatf("storm round %0d", round + 1);

    restart(env);
    round_holes = 0;
    $display("cycle %0d: %s: %0d jobs retire with reads owed, %0d kept in the block and replaced %0d times", env.cycle,
             name, retired, SLOTS, DROPS_PER_ROUND);

    // Hold the port, fill the beat buffer, and let jobs retire with their reads owed
    env.mau.hold_low = 1'b1;
    held_from = env.cycle;
    repeat (BEAT_DEPTH) sent.push_back(send(env, mask_load(), "fills the beat buffer"));
    for (int i = 0; i < retired; i++) begin
      issue_instr job = send(env, make_job(), "retires with reads owed");
      sent.push_back(job);
      jobs.push_back(job);
    end
    wait_all(env, sent);

    // Jobs kept in the block
    env.vcu.retire_hold_until = env.cycle + 100000;
    for (int s = 0; s < SLOTS; s++) begin
      slots[s] = send(env, make_job(), "kept in the block");
      sent.push_back(slots[s]);
      jobs.push_back(slots[s]);
    end
    env.wait_dispatched(slots[SLOTS-1]);
    env.wait_cycles(4);
    $display("cycle %0d: %0d jobs owe reads before the drops", env.cycle, live_jobs(env));

    // Replace the oldest kept instruction each time, so that a younger job is always behind it
    $assertoff(0, tb_issue.dut);
    while (round_drops < DROPS_PER_ROUND) begin
      int oldest = 0;
      int live_slots = 0;
      int owed = live_jobs(env);
      issue_instr victim;
      issue_instr replacer;
      int waited = 0;
      for (int s = 0; s < SLOTS; s++) begin
        live_slots += int'(slots[s].reads.size() > 0);
        if (slots[s].order < slots[oldest].order) oldest = s;
      end
      victim = slots[oldest];

      // A job replaces a job unless enough jobs stay behind; a job always replaces an ALU op
      if (victim.reads.size() > 0 && live_slots > 2 && owed > JOB_DEPTH - 4 && chance(40)) replacer = make_alu();
      else replacer = make_job();
      env.vcu.replace_target = victim;
      env.vcu.replace_armed = 1'b1;
      sent.push_back(send(env, replacer, $sformatf("replaces %s", victim.name())));
      if (replacer.reads.size() > 0) jobs.push_back(replacer);
      while (env.vcu.replace_victim != victim && waited < 100) begin
        env.wait_cycles(1);
        waited++;
      end
      if (env.vcu.replace_victim != victim) begin
        env.sb.fail($sformatf("%s: %s never replaced", name, victim.name()));
        env.vcu.replace_armed = 1'b0;
        env.vcu.replace_target = null;
        break;
      end
      env.vcu.replace_victim = null;
      slots[oldest] = replacer;
      round_drops++;
      drops++;
      job_drops += int'(victim.reads.size() > 0);
      round_holes += int'(victim.next_read < victim.reads.size());
      env.wait_cycles(urange(1, 3));
      owed = live_jobs(env);
      most_owed = max2(most_owed, owed);
      least_owed = min2(least_owed, owed);
      if (round_drops % 16 == 0)
        $display("cycle %0d: %s: %0d drops, %0d jobs owe reads, error status %b", env.cycle, name, round_drops, owed,
                 env.seen_errors);
    end
    env.wait_cycles(6);
    $asserton(0, tb_issue.dut);

    // Let the kept instructions retire, then hold the port a while longer
    env.vcu.retire_hold_until = env.cycle;
    env.wait_cycles(urange(20, 60));
    longest_hold = max2(longest_hold, env.cycle - held_from);
    $display("cycle %0d: %s: port released after %0d cycles, %0d jobs owe reads", env.cycle, name,
             env.cycle - held_from, live_jobs(env));

    // Every job that was not dropped makes every read, in order
    env.mau.hold_low = 1'b0;
    settle(env, sent, 1000, ok);
    env.sb.check(ok, $sformatf("%s: reads or beats still owed 1000 cycles after the release", name));
    check_reads(env, name, jobs);
    env.sb.check(env.seen_errors[IERR_REPLACE] === 1'b1, $sformatf("%s: IERR_REPLACE not set", name));
    env.sb.check(env.seen_errors[IERR_JOB_OVERFLOW] !== 1'b1, $sformatf("%s: IERR_JOB_OVERFLOW set", name));
  endtask

  // Say what the queue held when the overflow bit rises
  virtual function void observe(issue_env env, issue_in_t in, issue_out_t out);
    if (in.rst_n !== 1'b1) begin
      overflow_noted = 1'b0;
      return;
    end
    if (out.err_status[IERR_JOB_OVERFLOW] === 1'b1 && !overflow_noted) begin
      overflow_noted = 1'b1;
      $display("cycle %0d: IERR_JOB_OVERFLOW set with %0d instructions owing reads and %0d dropped with reads owed behind the held port",
               env.cycle, live_jobs(env), round_holes);
    end
  endfunction
endclass

// Runs of 4, 8, 12 and 16 consecutive jobs dropped by replacement behind a held port, then the port
// released; the wait of the read behind each run is printed against the model's liveness bound
class issue_depth_hole_wait_test extends issue_depth_test;
  `issue_register_test(issue_depth_hole_wait_test, "depth_hole_wait")

  // Due state of the model's next owed read as it stood after the previous cycle
  int saved_order = -1;
  int saved_index;
  int saved_since = NEVER;

  // Waits of the current round
  issue_instr behind;
  int behind_read_at;
  int behind_wait;
  int round_wait;
  int worst_of[int];
  int rounds;
  int over_bound;

  virtual task run(issue_env env);
    int lengths[4] = '{4, 8, 12, 16};
    foreach (lengths[l])
      for (int variant = 0; variant < 4; variant++) one_round(env, lengths[l], variant);
    restart(env);
    foreach (worst_of[length])
      $display("run of %0d holes: longest wait of the read behind it %0d cycles (bound %0d)", length,
               worst_of[length], issue_ref_model::LIVENESS_CYCLES);
    $display("%0d rounds, %0d with the read behind the holes over the bound", rounds, over_bound);
  endtask

  task one_round(issue_env env, int length, int variant);
    issue_instr sent[$];
    issue_instr jobs[$];
    issue_instr kept[$];
    int prefix = variant < 2 ? 1 : JOB_DEPTH - BEAT_DEPTH - length - 1;
    bit youngest_first = variant % 2;
    int errors_before = env.sb.errors;
    int released;
    bit ok;
    string name = $sformatf("%0d holes, %0d jobs ahead, %s first", length, prefix,
                            youngest_first ? "youngest" : "oldest");

    restart(env);
    rounds++;
    behind = null;
    behind_read_at = -1;
    behind_wait = -1;
    round_wait = 0;
    $display("cycle %0d: round %0d: %s", env.cycle, rounds, name);

    // Hold the port, fill the beat buffer, and let the jobs ahead retire with their reads owed
    env.mau.hold_low = 1'b1;
    repeat (BEAT_DEPTH) sent.push_back(send(env, mask_load(), "fills the beat buffer"));
    for (int i = 0; i < prefix; i++) begin
      issue_instr job = send(env, mask_load(), "ahead of the holes");
      sent.push_back(job);
      jobs.push_back(job);
    end
    wait_all(env, sent);

    // Consecutive jobs kept in the block, then each replaced by an ALU op with no retire record
    env.vcu.retire_hold_until = env.cycle + 100000;
    for (int i = 0; i < length; i++) begin
      issue_instr job = send(env, mask_load(), "dropped");
      sent.push_back(job);
      kept.push_back(job);
    end
    env.wait_dispatched(kept[$]);
    env.wait_cycles(4);
    $assertoff(0, tb_issue.dut);
    for (int i = 0; i < length; i++) begin
      issue_instr victim = kept[youngest_first ? length - 1 - i : i];
      issue_instr replacer = make_alu();
      int waited = 0;
      env.vcu.replace_target = victim;
      env.vcu.replace_armed = 1'b1;
      sent.push_back(send(env, replacer, $sformatf("replaces %s", victim.name())));
      while (env.vcu.replace_victim != victim && waited < 100) begin
        env.wait_cycles(1);
        waited++;
      end
      if (env.vcu.replace_victim != victim) begin
        env.sb.fail($sformatf("%s: %s never replaced", name, victim.name()));
        env.vcu.replace_armed = 1'b0;
        env.vcu.replace_target = null;
        break;
      end
      env.vcu.replace_victim = null;
    end
    env.wait_cycles(6);
    $asserton(0, tb_issue.dut);

    // Jobs behind the holes, once the replacing ALU ops have retired
    env.vcu.retire_hold_until = env.cycle;
    behind = send(env, mask_load(), "behind the holes");
    sent.push_back(behind);
    jobs.push_back(behind);
    repeat (2) begin
      issue_instr job = send(env, make_job(), "behind the holes");
      sent.push_back(job);
      jobs.push_back(job);
    end
    env.wait_dispatched(sent[$]);
    env.wait_cycles(urange(4, 10));
    $display("cycle %0d: %0d jobs owe reads, port released", env.cycle, live_jobs(env));

    released = env.cycle;
    env.mau.hold_low = 1'b0;
    settle(env, sent, 1000, ok);
    env.sb.check(ok, $sformatf("%s: reads or beats still owed 1000 cycles after the release", name));
    check_reads(env, name, jobs);
    env.sb.check(env.seen_errors == 1 << IERR_REPLACE,
                 $sformatf("%s: error status %b, want only IERR_REPLACE", name, env.seen_errors));
    worst_of[length] = max2(worst_of.exists(length) ? worst_of[length] : 0, behind_wait);
    if (behind_wait > issue_ref_model::LIVENESS_CYCLES) over_bound++;
    $display("cycle %0d: %s: read behind the holes made in %0d after the release in %0d, waited %0d cycles (%s the bound of %0d), longest wait in the round %0d, %s",
             env.cycle, name, behind_read_at, released, behind_wait,
             behind_wait > issue_ref_model::LIVENESS_CYCLES ? "over" : "within", issue_ref_model::LIVENESS_CYCLES,
             round_wait, env.sb.errors == errors_before ? "passed" : "failed");
  endtask

  // Follow the model's due state: a read made in a cycle waited from the first cycle it was due
  virtual function void observe(issue_env env, issue_in_t in, issue_out_t out);
    if (in.rst_n !== 1'b1) begin
      saved_order = -1;
      saved_since = NEVER;
      return;
    end
    if (env.refm.read_job != null) begin
      issue_instr job = env.refm.read_job;
      int waited = 0;
      if (saved_order == job.order && saved_index == job.next_read - 1 && saved_since < NEVER)
        waited = env.cycle - saved_since;
      round_wait = max2(round_wait, waited);
      if (job == behind && job.next_read == 1) begin
        behind_wait = waited;
        behind_read_at = env.cycle;
      end
    end
    saved_order = env.refm.due_order;
    saved_index = env.refm.due_index;
    saved_since = env.refm.due_since;
  endfunction
endclass
