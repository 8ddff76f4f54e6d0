// Operand job holes

// Base of the hole tests: memory instructions that owe operand reads behind a held operand port,
// dropped while younger ones still owe reads, then counted against the job depth
class issue_hole_test extends issue_directed_test;
  localparam int HOLD_FOREVER = 32'h3000_0000;
  localparam int SETTLE_CYCLES = 1200;

  int total_rounds = 8;
  int next_dst;
  int rounds;
  int failed_rounds;
  int errors_before;

  // Retire record whose scalar tag is swapped for a foreign one in the cycle it is sent
  issue_instr forge_for;
  issue_instr forge_also;
  int forge_at = -1;
  int forged_at = -1;
  int forged;
  bit overflow_noted;

  // Jobs of the current round, the dropped ones, and the overflow the model calls for
  issue_instr jobs[$];
  issue_instr dropped[$];
  issue_instr overflowed[$];

  virtual function void setup(issue_env env);
    env.fast_ports();
    env.knobs.max_cycles = 2000000;
    env.knobs.progress_every = 20000;
    env.knobs.max_errors = 4000;
    env.sb.max_printed = 60;
    more_setup(env);
  endfunction

  virtual function void more_setup(issue_env env);
  endfunction

  // Destinations rotate over v16..v31, clear of v0 and the index registers
  function int pick_dst(int regs);
    next_dst = (next_dst + regs) % 16;
    next_dst -= next_dst % regs;
    return 16 + next_dst;
  endfunction

  function issue_instr mask_load();
    issue_instr instr = make(FU_LOAD, EEW_32, 8, 0, 1, 1'b1);
    dst(instr, DST_STEP, pick_dst(1), 0, EEW_32);
    return instr;
  endfunction

  // Masked load or store, indexed one, or both; index groups sit in v1..v15
  function issue_instr make_job(bit store);
    int variant = urange(0, 2);
    issue_instr instr;
    if (variant == 0) begin
      instr = make(store ? FU_STORE : FU_LOAD, EEW_32, urange(1, 8), 0, 1, 1'b1);
      if (store) src(instr, urange(0, 2), SRC_STEP, pick_dst(1), 0, EEW_32);
      else dst(instr, DST_STEP, pick_dst(1), 0, EEW_32);
    end else begin
      eew_e eew = eew_e'(urange(0, 3));
      int count = urange(0, 3);
      int regs = 1 << count;
      int elems = reg_elems(eew);
      int index_base = urange(1, 16 / regs - 1) * regs;
      int evl = urange((regs - 1) * elems + 1, regs * elems);
      int slot = urange(0, 2);
      instr = make(store ? FU_STORE : FU_LOAD, eew, evl, chance(20) ? urange(0, evl - 1) : 0, 1, variant == 2);
      if (store) src(instr, slot, SRC_STEP, pick_dst(regs), count, eew);
      else dst(instr, DST_STEP, pick_dst(regs), count, eew);
      src(instr, store ? (slot + 1) % NUM_SRCS : slot, SRC_INDEX, index_base, count, eew);
    end
    return instr;
  endfunction

  function issue_instr send_job(issue_env env, string note);
    issue_instr job = send(env, make_job(chance(40)), note);
    jobs.push_back(job);
    return job;
  endfunction

  // Same, without a line in the log, for the jobs that only take ring places
  function issue_instr quiet_send(issue_env env, issue_instr instr, string note);
    instr.note = note;
    instr.build();
    return env.send(instr);
  endfunction

  static function bit owes(issue_instr job);
    return !job.reset_lost && !job.overflow && job.kill_cycle == NEVER && job.drop_cycle == NEVER
        && job.next_read < job.reads.size();
  endfunction

  // Instructions with reads owed, as the model counts them at a join, the staged ones included
  function int owed_jobs(issue_env env);
    int count = 0;
    foreach (env.refm.jobs[i]) count += int'(owes(env.refm.jobs[i]));
    return count;
  endfunction

  // Dropped or killed jobs of the round that still had reads left
  function int holes();
    int count = 0;
    foreach (dropped[i]) count += int'(dropped[i].next_read < dropped[i].reads.size());
    return count;
  endfunction

  function bit done(issue_instr instr);
    return instr.retire_cycle < NEVER || instr.vcu_kill_cycle < NEVER || instr.forgotten || instr.reset_lost;
  endfunction

  // Start a round from reset with the port ready
  task restart(issue_env env);
    env.mau.hold_low = 1'b0;
    env.mau.ready_pct = 100;
    env.vcu.retire_hold_until = -1;
    env.vcu.replace_armed = 1'b0;
    env.vcu.replace_target = null;
    env.vcu.replace_victim = null;
    env.vcu.force_kill = 1'b0;
    env.vcu.force_kill_instr = null;
    foreach (env.vcu.queue[i]) env.vcu.queue[i].reset_lost = 1'b1;
    env.vcu.queue.delete();
    foreach (env.fus[f]) env.fus[f].ready_low_until = -1;
    forge_for = null;
    env.assert_reset(2);
    while (env.reset_left > 0) env.wait_cycles(1);
    env.wait_cycles(1);
    $asserton(0, tb_issue.dut);
    jobs.delete();
    dropped.delete();
    overflowed.delete();
    errors_before = env.sb.errors;
  endtask

  // Pass single-read loads through the ready port, so that the next job takes ring place count
  task set_position(issue_env env, int count);
    issue_instr prefix[$];
    bit ok;
    for (int i = 0; i < count; i++) prefix.push_back(quiet_send(env, mask_load(), "sets the ring position"));
    settle(env, prefix, 40 * count + 100, ok);
    if (!ok) env.sb.fail($sformatf("round %0d: ring position jobs not through", rounds));
  endtask

  // Three single-read loads whose beats fill the buffer of the held port
  task fill_beats(issue_env env);
    issue_instr fill[$];
    env.mau.hold_low = 1'b1;
    repeat (BEAT_DEPTH) fill.push_back(quiet_send(env, mask_load(), "fills the beat buffer"));
    wait_all(env, fill);
  endtask

  // Wait until every instruction is done and every read and beat is through
  task automatic settle(issue_env env, issue_instr instrs[$], int limit, output bit ok);
    ok = 1'b0;
    for (int waited = 0; waited < limit; waited++) begin
      bit all_done = env.refm.jobs.size() == 0 && env.refm.beats.size() == 0 && env.vcu.queue.size() == 0
          && env.vcu.entries.size() == 0;
      foreach (instrs[i]) if (!done(instrs[i])) all_done = 1'b0;
      if (all_done) begin
        ok = 1'b1;
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // Wait until a dispatch has joined, or was dropped in its dispatch stage
  task wait_joined(issue_env env, issue_instr instr);
    env.wait_dispatched(instr);
    while (env.cycle <= instr.dispatch_cycle + 1) env.wait_cycles(1);
  endtask

  // Replace one instruction in the block with no retire record, or with one of a foreign scalar tag
  task replace(issue_env env, issue_instr victim, issue_instr replacer, bit foreign, output bit ok);
    int waited = 0;
    ok = 1'b0;
    if (env.vcu.index_of(victim) < 0) return;
    $assertoff(0, tb_issue.dut);
    env.vcu.replace_target = victim;
    env.vcu.replace_armed = 1'b1;
    void'(send(env, replacer, $sformatf("replaces %s", victim.name())));
    if (replacer.reads.size() > 0) jobs.push_back(replacer);
    while (env.vcu.replace_victim != victim && waited < 100) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.vcu.replace_victim != victim) begin
      env.sb.fail($sformatf("round %0d: %s never replaced", rounds, victim.name()));
      return;
    end
    env.vcu.replace_victim = null;
    if (foreign) begin
      forge_for = victim;
      forge_also = replacer;
      forge_at = env.cycle;
    end
    wait_joined(env, replacer);
    env.sb.check(victim.drop_cycle == replacer.dispatch_cycle + 1,
                 $sformatf("model: %s not dropped by %s", victim.name(), replacer.name()));
    dropped.push_back(victim);
    $display("cycle %0d: %s dropped in cycle %0d with %0d of %0d reads made, %0d instructions owe reads",
             env.cycle, victim.name(), victim.drop_cycle, victim.next_read, victim.reads.size(), owed_jobs(env));
    ok = 1'b1;
  endtask

  // Release the port and retirement, let every read through, and check each job's reads
  task finish_round(issue_env env, string what);
    bit ok;
    env.mau.hold_low = 1'b0;
    env.mau.ready_pct = 100;
    env.vcu.retire_hold_until = -1;
    foreach (env.fus[f]) env.fus[f].ready_low_until = -1;
    settle(env, jobs, SETTLE_CYCLES, ok);
    if (!ok) begin
      env.sb.fail($sformatf("round %0d: reads or beats still owed %0d cycles after the port was released", rounds,
                            SETTLE_CYCLES));
      foreach (env.refm.jobs[i])
        if (env.refm.jobs[i].next_read < env.refm.jobs[i].reads.size())
          $display("cycle %0d: %s made %0d of its %0d reads%s", env.cycle, env.refm.jobs[i].name(),
                   env.refm.jobs[i].next_read, env.refm.jobs[i].reads.size(),
                   env.refm.jobs[i].overflow ? ", refused for the job depth" : "");
    end
    foreach (jobs[i]) begin
      issue_instr job = jobs[i];
      bit refused = 1'b0;
      if (job.reset_lost || job.drop_cycle < NEVER || job.kill_cycle < NEVER || !job.joined) continue;
      foreach (overflowed[k]) if (overflowed[k] == job) refused = 1'b1;
      if (refused) begin
        env.sb.check(job.next_read == 0, $sformatf("%s made %0d reads after it overflowed", job.name(), job.next_read));
        continue;
      end
      env.sb.check(!job.overflow, $sformatf("round %0d: %s found the job depth full", rounds, job.name()));
      env.sb.check(job.next_read == job.reads.size(),
                   $sformatf("round %0d: %s made %0d of its %0d reads", rounds, job.name(), job.next_read,
                             job.reads.size()));
    end
    if (env.sb.errors != errors_before) begin
      failed_rounds++;
      $display("cycle %0d: round %0d failed: %s", env.cycle, rounds, what);
    end else $display("cycle %0d: round %0d passed", env.cycle, rounds);
    if (!ok) restart(env);
  endtask

  // The scalar tag of a due retire record swapped for one that no instruction of its tag has
  virtual function void drive(issue_env env, ref issue_in_t in);
    scalar_tag_t stag;
    bit taken;
    if (forge_for == null || env.cycle != forge_at) return;
    stag = scalar_tag_t'(forge_for.stag + 1);
    do begin
      taken = stag == forge_for.stag || (forge_also != null && stag == forge_also.stag);
      foreach (env.refm.instrs[i])
        if (env.refm.instrs[i].tag == forge_for.tag && env.refm.instrs[i].stag == stag) taken = 1'b1;
      if (taken) stag++;
    end while (taken);
    if (in.ret_valid && in.ret.tag != forge_for.tag)
      $display("cycle %0d: a record of tag %0d is due, so no record of another scalar tag", env.cycle, in.ret.tag);
    else begin
      if (!in.ret_valid) in.ret = random_retire_t();
      in.ret_valid = 1'b1;
      in.ret.tag = forge_for.tag;
      in.ret.stag = stag;
      env.refm.strays_allowed = 1'b1;
      forged_at = env.cycle;
      forged++;
      $display("cycle %0d: retire record tag %0d with scalar tag %0d, not %0d of %s", env.cycle, in.ret.tag,
               in.ret.stag, forge_for.stag, forge_for.name());
    end
    forge_for = null;
  endfunction

  virtual function void observe(issue_env env, issue_in_t in, issue_out_t out);
    if (forged_at == env.cycle) env.refm.strays_allowed = 1'b0;

    // Say what the jobs held when the overflow bit rises with no overflow called for
    if (in.rst_n !== 1'b1) overflow_noted = 1'b0;
    else if (out.err_status[IERR_JOB_OVERFLOW] === 1'b1 && !overflow_noted) begin
      overflow_noted = 1'b1;
      if (!env.refm.expected_errors[IERR_JOB_OVERFLOW]) begin
        int joined = 0;
        foreach (env.refm.jobs[i]) joined += int'(env.refm.jobs[i].joined && owes(env.refm.jobs[i]));
        $display("cycle %0d: IERR_JOB_OVERFLOW set with %0d joined instructions owing reads, the refused one included, and %0d jobs dropped with reads left in this round",
                 env.cycle, joined, holes());
      end
    end
  endfunction

  virtual function void final_check(issue_env env);
    $display("%0d rounds, %0d failed", rounds, failed_rounds);
  endfunction
endclass

// With exactly JOB_DEPTH instructions owing reads, one of those still in the block (the oldest
// of them, one in the middle or the youngest, at every ring position) is replaced by a memory
// instruction that owes reads. The replaced one is dropped in the cycle the replacer joins, so
// the replacer finds JOB_DEPTH - 1 and its reads must be made.
class issue_hole_replace_owing_test extends issue_hole_test;
  `issue_register_test(issue_hole_replace_owing_test, "hole_replace_owing")

  string where_names[3] = '{"oldest in the block", "middle", "youngest"};
  bit [JOB_DEPTH-1:0] positions[3];
  int refused;

  virtual function void more_setup(issue_env env);
    total_rounds = 3 * JOB_DEPTH;
  endfunction

  virtual task run(issue_env env);
    for (int round = 0; round < total_rounds; round++) one_round(env, round % JOB_DEPTH, round / JOB_DEPTH);
    restart(env);
    env.wait_idle();
  endtask

  task one_round(issue_env env, int pos, int where);
    int kept = where == 1 ? urange(3, NUM_ENTRIES) : urange(1, NUM_ENTRIES);
    int retired = JOB_DEPTH - kept;
    int victim_index = where == 0 ? 0 : where == 2 ? kept - 1 : urange(1, kept - 2);
    int prefix = ((pos - BEAT_DEPTH - retired - victim_index) % JOB_DEPTH + JOB_DEPTH) % JOB_DEPTH;
    bit foreign = chance(30);
    string what = $sformatf("%s of %0d kept, ring position %0d, %0d retired with reads owed%s", where_names[where],
                            kept, pos, retired, foreign ? ", record of another scalar tag" : "");
    issue_instr kept_jobs[$];
    issue_instr victim;
    issue_instr replacer;
    bit ok;

    rounds++;
    restart(env);
    $display("cycle %0d: round %0d: %s", env.cycle, rounds, what);
    set_position(env, prefix + urange(0, 1) * JOB_DEPTH);
    fill_beats(env);

    // Jobs that retire with their reads owed
    for (int i = 0; i < retired; i++) void'(send_job(env, "retires with reads owed"));
    foreach (jobs[i]) env.wait_done(jobs[i]);

    // Jobs kept in the block
    env.vcu.retire_hold_until = HOLD_FOREVER;
    for (int i = 0; i < kept; i++) kept_jobs.push_back(send_job(env, "kept in the block"));
    env.wait_dispatched(kept_jobs[$]);
    env.wait_cycles(urange(3, 6));
    env.sb.check(owed_jobs(env) == JOB_DEPTH,
                 $sformatf("round %0d: %0d instructions owe reads before the replacement, want %0d", rounds,
                           owed_jobs(env), JOB_DEPTH));

    // Replace the victim with a job that owes reads
    victim = kept_jobs[victim_index];
    replacer = make_job(chance(40));
    replace(env, victim, replacer, foreign, ok);
    if (ok) begin
      positions[where][pos] = 1'b1;
      env.sb.check(!replacer.overflow, $sformatf("model: %s finds the job depth full", replacer.name()));
      $display("cycle %0d: %s joined with %0d instructions owing reads besides it", env.cycle, replacer.name(),
               owed_jobs(env) - 1);
    end
    env.wait_cycles(4);
    $asserton(0, tb_issue.dut);
    if (env.seen_errors[IERR_JOB_OVERFLOW] === 1'b1) begin
      refused++;
      env.sb.fail($sformatf("round %0d: IERR_JOB_OVERFLOW set after %s replaced %s", rounds, replacer.name(),
                            victim.name()));
    end
    env.sb.check(env.seen_errors[IERR_REPLACE] === 1'b1, $sformatf("round %0d: IERR_REPLACE not set", rounds));
    finish_round(env, what);
  endtask

  virtual function void final_check(issue_env env);
    super.final_check(env);
    foreach (positions[w])
      $display("ring positions of %s victims: %b", where_names[w], positions[w]);
    $display("rounds with IERR_JOB_OVERFLOW set: %0d", refused);
    foreach (positions[w])
      env.sb.check(positions[w] == '1, $sformatf("%s victims missed ring positions %b", where_names[w], ~positions[w]));
  endfunction
endclass

// The rounds of hole_replace_owing with a kill broadcast in the replacement cycle that names only
// tags with no instruction in the block, and rounds in which a memory instruction that owes reads
// joins a ring whose JOB_DEPTH places are taken, one of them by a job dropped one to five cycles
// before, with such a kill in its join cycle. The dropping dispatch owes no reads, or it owes reads
// and joins in the drop cycle. The kill is ignored, so the joining instruction finds JOB_DEPTH - 1
// owing and its reads must be made. Every tag left free at that point belongs to a job that retired
// with its reads owed, whose reads must go on as well.
class issue_hole_replace_stray_kill_test extends issue_hole_replace_owing_test;
  `issue_register_test(issue_hole_replace_stray_kill_test, "hole_replace_stray_kill")

  localparam int TRIES = 4;

  // Stray kill due in the join cycle of a replacing dispatch, or of one chosen instruction
  bit kill_on_replace;
  issue_instr kill_for;
  issue_instr kill_joiner;
  int kill_cycle = -1;
  logic [NUM_ENTRIES-1:0] kill_mask;
  bit kill_sent;

  string replacer_names[2] = '{"an ALU instruction", "a memory instruction"};
  bit [JOB_DEPTH-1:0] replace_positions[3];
  bit [JOB_DEPTH-1:0] join_positions[2][3];
  bit [JOB_DEPTH-1:0] late_positions[3];
  int replace_kills;
  int join_kills;
  int retries;
  int joins_refused[3];

  virtual task run(issue_env env);
    for (int where = 0; where < 3; where++)
      for (int pos = 0; pos < JOB_DEPTH; pos++) begin
        replace_round(env, pos, where);
        join_round(env, pos, where, 0, 1'b0);
        join_round(env, pos, where, 0, 1'b1);
        join_round(env, pos, where, urange(1, 4), chance(50));
      end
    restart(env);
    env.wait_idle();
  endtask

  // Run a round of hole_replace_owing, and run it again when its kept jobs leave no tag free for the kill
  task replace_round(issue_env env, int pos, int where);
    for (int tries = 0; tries < TRIES; tries++) begin
      kill_sent = 1'b0;
      kill_on_replace = 1'b1;
      one_round(env, pos, where);
      kill_on_replace = 1'b0;
      if (kill_sent) begin
        replace_positions[where][pos] = 1'b1;
        return;
      end
      retries++;
      $display("cycle %0d: round %0d sent no kill, so it is run again", env.cycle, rounds);
    end
  endtask

  // Fill the ring with owed jobs that owe reads, those retired with their reads owed first and then
  // those kept in the block, with the kept job at victim_index on ring position pos
  task fill_owing(issue_env env, int pos, int owed, int kept, int victim_index, ref issue_instr kept_jobs[$]);
    int retired = owed - kept;
    int prefix = ((pos - BEAT_DEPTH - retired - victim_index) % JOB_DEPTH + JOB_DEPTH) % JOB_DEPTH;
    set_position(env, prefix + urange(0, 1) * JOB_DEPTH);
    fill_beats(env);

    // Jobs that retire with reads owed
    for (int i = 0; i < retired; i++) void'(send_job(env, "retires with reads owed"));
    foreach (jobs[i]) env.wait_done(jobs[i]);

    // Jobs kept in the block
    env.vcu.retire_hold_until = HOLD_FOREVER;
    for (int i = 0; i < kept; i++) kept_jobs.push_back(send_job(env, "kept in the block"));
    env.wait_dispatched(kept_jobs[$]);
    env.wait_cycles(urange(3, 6));
    env.sb.check(owed_jobs(env) == owed,
                 $sformatf("round %0d: %0d instructions owe reads before the replacement, want %0d", rounds,
                           owed_jobs(env), owed));
  endtask

  // Drop a kept job by a replacing dispatch, and let a new job join gap + 1 cycles after the drop.
  // A replacing dispatch that owes reads takes the dropped job's share of JOB_DEPTH, so one job
  // fewer is owed before it.
  task join_round(issue_env env, int pos, int where, int gap, bit owing_replacer);
    int kept = where == 1 ? urange(3, NUM_ENTRIES - 2) : urange(1, NUM_ENTRIES - 2);
    int victim_index = where == 0 ? 0 : where == 2 ? kept - 1 : urange(1, kept - 2);
    int owed = owing_replacer ? JOB_DEPTH - 1 : JOB_DEPTH;
    bit foreign = chance(30);
    string what = $sformatf("join %0d cycles after the drop of %s of %0d kept by %s, ring position %0d, %0d retired%s",
                            gap + 1, where_names[where], kept, replacer_names[owing_replacer], pos, owed - kept,
                            foreign ? ", record of another scalar tag" : "");
    issue_instr kept_jobs[$];
    issue_instr victim;
    issue_instr replacer;
    issue_instr joiner = make_job(chance(40));
    bit replaced;
    bit ok;

    rounds++;
    restart(env);
    $display("cycle %0d: round %0d: %s", env.cycle, rounds, what);
    fill_owing(env, pos, owed, kept, victim_index, kept_jobs);

    // Leave a hole in the ring, and queue the joining job gap cycles after the replacing dispatch,
    // so that with no gap it is dispatched in the replacement cycle
    victim = kept_jobs[victim_index];
    if (owing_replacer) replacer = make_job(chance(40));
    else begin
      replacer = make(FU_ALU, EEW_32, 8);
      dst(replacer, DST_STEP, pick_dst(1), 0, EEW_32);
      src(replacer, 0, SRC_STEP, pick_dst(1), 0, EEW_32);
    end
    kill_sent = 1'b0;
    fork
      begin
        replace(env, victim, replacer, foreign, ok);
        replaced = 1'b1;
      end
      begin
        while (replacer.dispatch_cycle == NEVER && !replaced) env.wait_cycles(1);
        if (replacer.dispatch_cycle < NEVER) begin
          env.wait_cycles(gap);
          kill_for = joiner;
          void'(send(env, joiner, "joins the full ring"));
          jobs.push_back(joiner);
        end
      end
    join
    if (!ok) begin
      kill_for = null;
      $asserton(0, tb_issue.dut);
      finish_round(env, what);
      return;
    end

    // Join with a stray kill in the join cycle
    wait_joined(env, joiner);
    kill_for = null;
    env.sb.check(joiner.dispatch_cycle == replacer.dispatch_cycle + gap + 1,
                 $sformatf("round %0d: %s dispatched in cycle %0d, want %0d", rounds, joiner.name(),
                           joiner.dispatch_cycle, replacer.dispatch_cycle + gap + 1));
    if (!kill_sent)
      env.sb.fail($sformatf("round %0d: no tag free for a kill in the join cycle of %s", rounds, joiner.name()));
    else if (gap > 0) late_positions[where][pos] = 1'b1;
    else join_positions[owing_replacer][where][pos] = 1'b1;
    env.sb.check(!joiner.overflow, $sformatf("model: %s finds the job depth full", joiner.name()));
    env.wait_cycles(4);
    $asserton(0, tb_issue.dut);
    if (env.seen_errors[IERR_JOB_OVERFLOW] === 1'b1) begin
      joins_refused[gap > 0 ? 2 : int'(owing_replacer)]++;
      env.sb.fail($sformatf("round %0d: IERR_JOB_OVERFLOW set after %s joined behind the hole of %s", rounds,
                            joiner.name(), victim.name()));
    end
    env.sb.check(env.seen_errors[IERR_REPLACE] === 1'b1, $sformatf("round %0d: IERR_REPLACE not set", rounds));
    finish_round(env, what);
  endtask

  // Tags with no instruction in the block, none of them dispatched or retired in this cycle
  function void free_tags(issue_env env, issue_in_t in, ref int tags[$]);
    tags.delete();
    for (int tag = 0; tag < NUM_ENTRIES; tag++) begin
      bit busy = env.vcu.tag_busy(tag) || (in.disp_valid && int'(in.disp.tag) == tag)
          || (in.ret_valid && int'(in.ret.tag) == tag);
      foreach (env.refm.instrs[i])
        if (int'(env.refm.instrs[i].tag) == tag && !env.refm.instrs[i].dead(env.cycle)) busy = 1'b1;
      if (!busy) tags.push_back(tag);
    end
  endfunction

  // The staged instruction replaces one still in the block
  function bit replacing(issue_env env, issue_instr staged);
    foreach (env.refm.instrs[i])
      if (env.refm.instrs[i] != staged && env.refm.instrs[i].tag == staged.tag
          && env.refm.instrs[i].order < staged.order && !env.refm.instrs[i].dead(env.cycle))
        return 1'b1;
    return 1'b0;
  endfunction

  // Kill one free tag, or every free tag, in the join cycle
  virtual function void drive(issue_env env, ref issue_in_t in);
    issue_instr staged = env.vcu.last_dispatched;
    int tags[$];
    string text = "";
    super.drive(env, in);
    if (staged == null || staged.dispatch_cycle != env.cycle - 1) return;
    if (!(staged == kill_for || (kill_on_replace && replacing(env, staged)))) return;
    free_tags(env, in, tags);
    if (tags.size() == 0) begin
      $display("cycle %0d: no tag free for a kill as %s joins", env.cycle, staged.name());
      return;
    end
    if (in.kill_valid) begin
      $display("cycle %0d: a kill of the VCU is due as %s joins, so no stray kill", env.cycle, staged.name());
      return;
    end
    kill_mask = '0;
    if (chance(60)) kill_mask[tags[urange(0, tags.size() - 1)]] = 1'b1;
    else foreach (tags[i]) kill_mask[tags[i]] = 1'b1;
    in.kill_valid = 1'b1;
    in.kill_mask = kill_mask;
    env.refm.strays_allowed = 1'b1;
    kill_cycle = env.cycle;
    kill_joiner = staged;
    kill_sent = 1'b1;
    if (staged == kill_for) join_kills++;
    else replace_kills++;
    foreach (tags[i])
      if (kill_mask[tags[i]]) begin
        int owing = 0;
        foreach (env.refm.jobs[k])
          if (int'(env.refm.jobs[k].tag) == tags[i] && owes(env.refm.jobs[k])) owing++;
        text = {text, $sformatf(" %0d (%0d retired jobs owe reads)", tags[i], owing)};
      end
    $display("cycle %0d: kill of free tags%s as %s joins", env.cycle, text, staged.name());
  endfunction

  // Check that the model drops nothing for the kill and that the joining instruction finds JOB_DEPTH - 1 owing
  virtual function void observe(issue_env env, issue_in_t in, issue_out_t out);
    super.observe(env, in, out);
    if (kill_cycle != env.cycle) return;
    env.refm.strays_allowed = 1'b0;
    foreach (env.refm.instrs[i])
      if (kill_mask[env.refm.instrs[i].tag] && env.refm.instrs[i].kill_cycle == env.cycle)
        env.sb.fail($sformatf("model: the kill of a free tag killed %s", env.refm.instrs[i].name()));
    env.sb.check(kill_joiner.joined && kill_joiner.kill_cycle == NEVER,
                 $sformatf("model: %s did not join in the cycle of the kill (%s)", kill_joiner.name(),
                           env.refm.fate(kill_joiner)));
    env.sb.check(owed_jobs(env) - int'(owes(kill_joiner)) == JOB_DEPTH - 1,
                 $sformatf("model: %0d instructions owe reads besides %s, want %0d",
                           owed_jobs(env) - int'(owes(kill_joiner)), kill_joiner.name(), JOB_DEPTH - 1));
    $display("cycle %0d: %s joins with %0d instructions owing reads besides it%s", env.cycle, kill_joiner.name(),
             owed_jobs(env) - int'(owes(kill_joiner)), kill_joiner.overflow ? ", refused for the job depth" : "");
  endfunction

  virtual function void final_check(issue_env env);
    super.final_check(env);
    $display("stray kills in the replacement cycle: %0d, in the join cycle: %0d, rounds run again: %0d",
             replace_kills, join_kills, retries);
    $display("join rounds with IERR_JOB_OVERFLOW set, in the cycle after a drop by %s: %0d, by %s: %0d, later: %0d",
             replacer_names[0], joins_refused[0], replacer_names[1], joins_refused[1], joins_refused[2]);
    foreach (replace_positions[w]) begin
      $display("ring positions of %s victims with a stray kill: replacement %b, next join %b and %b, later join %b",
               where_names[w], replace_positions[w], join_positions[0][w], join_positions[1][w], late_positions[w]);
      env.sb.check(replace_positions[w] == '1,
                   $sformatf("%s victims missed a stray kill in the replacement cycle at ring positions %b",
                             where_names[w], ~replace_positions[w]));
      foreach (join_positions[k])
        env.sb.check(join_positions[k][w] == '1,
                     $sformatf("%s victims missed a stray kill in the cycle after a drop by %s at ring positions %b",
                               where_names[w], replacer_names[k], ~join_positions[k][w]));
      env.sb.check(late_positions[w] == '1,
                   $sformatf("%s victims missed a stray kill in a later join cycle at ring positions %b",
                             where_names[w], ~late_positions[w]));
    end
  endfunction
endclass

// Retired jobs owe reads, and the VCU is full of younger jobs that owe reads too. The VCU retires
// its head and dispatches into the head's slot in the same cycle, then kills the new instruction in
// its dispatch stage, while the head's retire record arrives with another scalar tag. The record
// frees nothing, so the kill names the old instruction as well, which is killed with its reads
// owed in the middle of the jobs. Such drops pile up while the port is held, some rounds kill
// younger jobs behind them, and then jobs are added until JOB_DEPTH owe reads: none of them may
// overflow, and the next one must.
class issue_hole_stray_kill_test extends issue_hole_test;
  `issue_register_test(issue_hole_stray_kill_test, "hole_stray_kill")

  string kill_names[4] = '{"no kill", "kill of every live job behind the holes", "kill from a middle live job",
                           "kill across a replaced job"};
  int stray_drops;
  int kills;
  int refused_early;
  int refused_at_depth;

  virtual function void more_setup(issue_env env);
    total_rounds = 24;
  endfunction

  virtual task run(issue_env env);
    for (int round = 0; round < total_rounds; round++) one_round(env, round % 4);
    restart(env);
    env.wait_idle();
  endtask

  // Fill every VCU tag with jobs that owe reads
  task fill_vcu(issue_env env);
    issue_instr last = null;
    while (env.vcu.entries.size() + env.vcu.queue.size() < NUM_ENTRIES) last = send_job(env, "kept in the block");
    if (last != null) env.wait_dispatched(last);
    env.wait_cycles(3);
  endtask

  // Retire the head, dispatch into its slot in that cycle, kill the new instruction in the next,
  // with the head's record carrying another scalar tag
  task stray_kill(issue_env env, output bit ok);
    issue_instr head;
    issue_instr late;
    int retire_at;
    ok = 1'b0;
    if (env.vcu.entries.size() != NUM_ENTRIES || env.vcu.next_tag != int'(env.vcu.entries[0].tag)) begin
      env.sb.fail($sformatf("round %0d: the VCU holds %0d entries and dispatches next into tag %0d", rounds,
                            env.vcu.entries.size(), env.vcu.next_tag));
      return;
    end
    head = env.vcu.entries[0];
    while (!env.vcu.retire_ready(head, env.cycle)) env.wait_cycles(1);
    late = send(env, make_job(chance(40)), $sformatf("dispatched into the slot of %s as it retires", head.name()));
    env.vcu.force_kill_instr = null;
    env.vcu.force_kill_from = env.cycle;
    env.vcu.force_kill = 1'b1;
    env.vcu.retire_hold_until = env.cycle - 1;
    retire_at = env.cycle;
    forge_for = head;
    forge_also = late;
    forge_at = env.cycle + 1;
    env.wait_cycles(1);
    env.vcu.retire_hold_until = HOLD_FOREVER;
    if (head.retire_cycle != retire_at || late.dispatch_cycle != retire_at || late.tag != head.tag) begin
      env.sb.fail($sformatf("round %0d: %s retired in cycle %0d and %s dispatched in cycle %0d, want both in %0d",
                            rounds, head.name(), head.retire_cycle, late.name(), late.dispatch_cycle, retire_at));
      return;
    end
    env.wait_cycles(1);
    env.sb.check(late.kill_cycle == retire_at + 1,
                 $sformatf("model: %s not killed in its dispatch stage", late.name()));
    env.sb.check(head.kill_cycle == retire_at + 1 && head.free_cycle == NEVER,
                 $sformatf("model: %s not killed by the broadcast of cycle %0d (%s)", head.name(), retire_at + 1,
                           env.refm.fate(head)));
    dropped.push_back(head);
    stray_drops++;
    $display("cycle %0d: %s killed with %0d of %0d reads made, %0d instructions owe reads, %0d holes", env.cycle,
             head.name(), head.next_read, head.reads.size(), owed_jobs(env), holes());
    ok = 1'b1;
  endtask

  // Kill the VCU's entries from position first on, the replaced ones' jobs below them included
  task kill_behind(issue_env env, int first);
    issue_instr from = env.vcu.entries[first];
    env.vcu.force_kill_instr = from;
    env.vcu.force_kill = 1'b1;
    while (env.vcu.force_kill) env.wait_cycles(1);
    env.wait_cycles(1);
    foreach (jobs[i])
      if (jobs[i].kill_cycle == env.cycle - 1 && jobs[i].next_read < jobs[i].reads.size()) dropped.push_back(jobs[i]);
    kills++;
    $display("cycle %0d: kill from %s, %0d instructions owe reads, %0d holes", env.cycle, from.name(), owed_jobs(env),
             holes());
  endtask

  task one_round(issue_env env, int variant);
    int older = urange(2, 6);
    int first_drops = urange(2, 4);
    int second_drops = variant == 0 ? urange(0, 2) : variant == 1 ? 0 : urange(1, 3);
    int prefix = urange(0, 2 * JOB_DEPTH - 1);
    string what = $sformatf("%0d retired with reads owed, %0d drops, %s, %0d drops, ring position %0d", older,
                            first_drops, kill_names[variant], second_drops, (prefix + BEAT_DEPTH) % JOB_DEPTH);
    int guard = 0;
    bit ok = 1'b1;
    issue_instr extra;

    rounds++;
    restart(env);
    $display("cycle %0d: round %0d: %s", env.cycle, rounds, what);
    set_position(env, prefix);
    fill_beats(env);
    for (int i = 0; i < older; i++) void'(send_job(env, "retires with reads owed"));
    foreach (jobs[i]) env.wait_done(jobs[i]);

    // Drops at the VCU's head, with live jobs behind them
    env.vcu.retire_hold_until = HOLD_FOREVER;
    fill_vcu(env);
    for (int k = 0; k < first_drops && ok; k++) begin
      stray_kill(env, ok);
      if (ok) fill_vcu(env);
    end

    // Younger jobs killed behind the holes
    if (ok && variant != 0) begin
      int first = variant == 1 ? 0 : urange(1, NUM_ENTRIES - 4);
      if (variant == 3) begin
        issue_instr victim = env.vcu.entries[urange(first + 1, NUM_ENTRIES - 2)];
        issue_instr replacer = make(FU_ALU, EEW_32, 8);
        dst(replacer, DST_STEP, pick_dst(1), 0, EEW_32);
        src(replacer, 0, SRC_STEP, pick_dst(1), 0, EEW_32);
        replace(env, victim, replacer, 1'b0, ok);
        env.wait_cycles(4);
        $asserton(0, tb_issue.dut);
      end
      if (ok) begin
        kill_behind(env, first);
        fill_vcu(env);
      end
    end
    for (int k = 0; k < second_drops && ok; k++) begin
      stray_kill(env, ok);
      if (ok) fill_vcu(env);
    end
    if (!ok) begin
      finish_round(env, what);
      return;
    end

    // Free the block's entries, whose reads stay owed, and add jobs until JOB_DEPTH owe reads
    $display("cycle %0d: %0d instructions owe reads, %0d holes, %0d records of another scalar tag so far",
             env.cycle, owed_jobs(env), holes(), forged);
    env.vcu.retire_hold_until = -1;
    while (owed_jobs(env) < JOB_DEPTH && guard < 2 * JOB_DEPTH) begin
      issue_instr job = send_job(env, "behind the holes");
      wait_joined(env, job);
      if (job.overflow) env.sb.fail($sformatf("model: %s overflows with fewer than %0d owing", job.name(), JOB_DEPTH));
      guard++;
    end
    env.wait_cycles(4);
    $display("cycle %0d: %0d instructions owe reads, %0d holes below the youngest", env.cycle, owed_jobs(env), holes());
    if (env.seen_errors[IERR_JOB_OVERFLOW] === 1'b1) begin
      refused_early++;
      env.sb.fail($sformatf("round %0d: IERR_JOB_OVERFLOW set before %0d instructions owe reads", rounds, JOB_DEPTH));
    end

    // One more job finds JOB_DEPTH owing, so its reads are refused
    $assertoff(0, tb_issue.dut);
    extra = send_job(env, "finds the job depth full");
    wait_joined(env, extra);
    env.sb.check(extra.overflow && env.refm.expected_errors[IERR_JOB_OVERFLOW],
                 $sformatf("model: %s does not overflow with %0d owing", extra.name(), owed_jobs(env)));
    if (extra.overflow) overflowed.push_back(extra);
    env.wait_cycles(4);
    if (env.seen_errors[IERR_JOB_OVERFLOW] === 1'b1) refused_at_depth++;
    $asserton(0, tb_issue.dut);
    finish_round(env, what);
  endtask

  virtual function void final_check(issue_env env);
    super.final_check(env);
    $display("drops by a kill with a record of another scalar tag: %0d, kills behind them: %0d", stray_drops, kills);
    $display("rounds with IERR_JOB_OVERFLOW before the job depth: %0d, at it: %0d", refused_early, refused_at_depth);
    env.sb.check(stray_drops >= 2 * total_rounds, $sformatf("only %0d drops", stray_drops));
  endfunction
endclass

// The fault as a program meets it: the operand port held for about 100 cycles, masked and indexed
// loads and stores dispatched every one to three cycles and retired as their steps complete, a
// stalled load FU that keeps a run of them in the block, three of those in the middle of the jobs
// replaced with no retire record, and more jobs until 29 to 31 owe reads. None may overflow, and
// every read must be made once the port is released.
class issue_hole_long_hold_test extends issue_hole_test;
  `issue_register_test(issue_hole_long_hold_test, "hole_long_hold")

  int most_owed;
  int refused;

  virtual function void more_setup(issue_env env);
    total_rounds = 8;
  endfunction

  virtual task run(issue_env env);
    for (int round = 0; round < total_rounds; round++) one_round(env);
    restart(env);
    env.wait_idle();
  endtask

  // A job in the block that owes reads and has a younger job owing reads behind it
  function issue_instr middle_victim(issue_env env);
    issue_instr candidates[$];
    issue_instr youngest = null;
    foreach (env.refm.jobs[i]) if (owes(env.refm.jobs[i])) youngest = env.refm.jobs[i];
    foreach (env.vcu.entries[i]) begin
      issue_instr entry = env.vcu.entries[i];
      if (entry.dispatch_cycle < env.cycle - 3 && owes(entry) && youngest != null && entry.order < youngest.order)
        candidates.push_back(entry);
    end
    if (candidates.size() == 0) return null;
    return candidates[urange(0, candidates.size() - 1)];
  endfunction

  task stream(issue_env env, int count);
    for (int i = 0; i < count; i++) begin
      void'(send_job(env, "stream"));
      env.wait_cycles(urange(1, 3));
    end
  endtask

  task one_round(issue_env env);
    int target = urange(JOB_DEPTH - 3, JOB_DEPTH - 1);
    int hold = urange(95, 110);
    int early = urange(6, 12);
    int position = urange(0, 2 * JOB_DEPTH - 1);
    string what = $sformatf("port held %0d cycles, %0d jobs before the load FU stalls, up to %0d owing, ring position %0d",
                            hold, early, target, position % JOB_DEPTH);
    int start;
    int replaced = 0;
    bit ok = 1'b1;

    rounds++;
    restart(env);
    $display("cycle %0d: round %0d: %s", env.cycle, rounds, what);
    set_position(env, position);
    start = env.cycle;
    env.mau.hold_low = 1'b1;
    stream(env, early);

    // A stalled load FU keeps the next jobs in the block, three of which are replaced
    env.fus[FU_LOAD].ready_low_until = env.cycle + urange(30, 40);
    stream(env, urange(5, 8));
    while (replaced < 3 && ok) begin
      issue_instr victim;
      issue_instr replacer;
      while (env.vcu.queue.size() > 0) env.wait_cycles(1);
      victim = middle_victim(env);
      if (victim == null) begin
        stream(env, 1);
        continue;
      end
      if (chance(50)) replacer = make_job(chance(40));
      else begin
        replacer = make(FU_ALU, EEW_32, 8);
        dst(replacer, DST_STEP, pick_dst(1), 0, EEW_32);
        src(replacer, 0, SRC_STEP, pick_dst(1), 0, EEW_32);
      end
      replace(env, victim, replacer, 1'b0, ok);
      replaced++;
      env.wait_cycles(urange(1, 3));
    end
    env.wait_cycles(3);
    $asserton(0, tb_issue.dut);
    $display("cycle %0d: %0d replaced, %0d instructions owe reads, %0d holes", env.cycle, replaced, owed_jobs(env),
             holes());

    // More jobs until the target owes reads, then the rest of the hold
    while (ok && owed_jobs(env) + env.vcu.queue.size() < target && env.cycle < start + 4 * hold) stream(env, 1);
    foreach (jobs[i]) wait_joined(env, jobs[i]);
    env.wait_cycles(4);
    most_owed = max2(most_owed, owed_jobs(env));
    $display("cycle %0d: %0d instructions owe reads with %0d holes below the youngest, port held since cycle %0d",
             env.cycle, owed_jobs(env), holes(), start);
    while (env.cycle < start + hold) env.wait_cycles(1);
    foreach (jobs[i])
      if (jobs[i].overflow) env.sb.fail($sformatf("model: %s overflows", jobs[i].name()));
    if (env.seen_errors[IERR_JOB_OVERFLOW] === 1'b1) begin
      refused++;
      env.sb.fail($sformatf("round %0d: IERR_JOB_OVERFLOW set with at most %0d instructions owing reads", rounds,
                            owed_jobs(env)));
    end
    finish_round(env, what);
  endtask

  virtual function void final_check(issue_env env);
    super.final_check(env);
    $display("most instructions owing reads: %0d, rounds with IERR_JOB_OVERFLOW set: %0d", most_owed, refused);
    env.sb.check(most_owed >= JOB_DEPTH - 3, $sformatf("at most %0d instructions owed reads", most_owed));
  endfunction
endclass
