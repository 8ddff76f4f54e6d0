// Operand-read jobs dropped by replacing dispatches

// Shape of one round
class issue_replace_plan;
  int prefix;
  bit fill = 1'b1;
  int retired;
  int kept = 1;
  int victims[$];
  int replacers[$];
  bit strays[$];
  int gap;
  bit chain;
  int kill_from = -1;
  int behind;
  bit full;
  int throttle_pct;
  int release_pct = 100;
  bit reset_first = 1'b1;
  string what = "";

  function void add_drop(int victim, int replacer, bit stray);
    victims.push_back(victim);
    replacers.push_back(replacer);
    strays.push_back(stray);
  endfunction

  function string describe();
    string kinds[3] = '{"alu", "plain", "job"};
    string text = $sformatf("%s: prefix %0d fill %0d retired %0d kept %0d, drops of", what, prefix, fill, retired, kept);
    foreach (victims[i])
      text = {text, $sformatf(" kept %0d by %s%s", victims[i], kinds[replacers[i]], strays[i] ? " with a stray record" : "")};
    text = {text, $sformatf(", gap %0d%s", gap, chain ? ", chained" : "")};
    if (kill_from >= 0) text = {text, $sformatf(", kill from %0d", kill_from)};
    text = {text, full ? ", behind up to the job depth" : $sformatf(", behind %0d", behind)};
    text = {text, throttle_pct > 0 ? $sformatf(", port at %0d%%", throttle_pct) : ", port held"};
    return {text, $sformatf(", released at %0d%%", release_pct)};
  endfunction
endclass

// Rounds of jobs held behind the operand port, some dropped by replacing dispatches with no
// retire record, then new jobs behind them and the port released
class issue_replace_test extends issue_directed_test;
  localparam int REPLACE_ALU = 0;
  localparam int REPLACE_PLAIN = 1;
  localparam int REPLACE_JOB = 2;
  localparam int BEAT_FILL = BEAT_DEPTH;

  int total_rounds = 64;
  bit sweep;

  // Jobs since the last reset, and the ring position of each job while it is exact
  int allocated;
  bit shifted;
  int slot[int];
  bit [JOB_DEPTH-1:0] positions;

  // Counts
  int rounds;
  int drops;
  int owed_drops;
  int strays_sent;
  int stuck_rounds;
  int most_owed;
  int most_live;
  int overflow_rounds;

  // Stray retire records due in the replacement cycle
  issue_instr stray_due[$];
  issue_instr stray_victim[$];
  int strays_cycle = -1;
  int next_dst;

  virtual function void setup(issue_env env);
    env.fast_ports();
    env.knobs.max_cycles = 1000000;
    env.knobs.progress_every = 20000;
    more_setup(env);
  endfunction

  virtual function void more_setup(issue_env env);
  endfunction

  virtual function issue_replace_plan make_plan(int round);
    return null;
  endfunction

  virtual task run(issue_env env);
    for (int round = 0; round < total_rounds; round++) one_round(env, make_plan(round));
    env.wait_idle();
  endtask

  // Destination registers rotate over v16..v31, away from v0 and the index registers
  function int pick_dst(int regs);
    next_dst = (next_dst + regs) % 16;
    next_dst -= next_dst % regs;
    return 16 + next_dst;
  endfunction

  function issue_instr filler();
    issue_instr instr = make(FU_LOAD, EEW_32, 8, 0, 1, 1'b1);
    dst(instr, DST_STEP, pick_dst(1), 0, EEW_32);
    instr.note = "mask read";
    return instr;
  endfunction

  // A memory instruction that owes reads: a mask read, index reads, or both
  function issue_instr make_job();
    bit store = chance(40);
    int variant = urange(0, 2);
    issue_instr instr;
    if (variant == 0) begin
      instr = make(store ? FU_STORE : FU_LOAD, EEW_32, urange(1, 8), 0, 1, 1'b1);
      if (store) src(instr, urange(0, 2), SRC_STEP, pick_dst(1), 0, EEW_32);
      else dst(instr, DST_STEP, pick_dst(1), 0, EEW_32);
      instr.note = "mask read";
    end else begin
      eew_e eew = eew_e'(urange(0, 3));
      int count = urange(0, 3);
      int regs = 1 << count;
      int elems = reg_elems(eew);
      int index_base = count == 0 ? urange(1, 15) : urange(1, 16 / regs - 1) * regs;
      int data_slot = urange(0, 2);
      int evl = urange((regs - 1) * elems + 1, regs * elems);
      int vstart = chance(25) ? urange(0, evl - 1) : 0;
      instr = make(store ? FU_STORE : FU_LOAD, eew, evl, vstart, 1, variant == 2);
      if (store) src(instr, data_slot, SRC_STEP, pick_dst(regs), count, eew);
      else dst(instr, DST_STEP, pick_dst(regs), count, eew);
      src(instr, store ? (data_slot + 1) % NUM_SRCS : data_slot, SRC_INDEX, index_base, count, eew);
      instr.note = variant == 2 ? "mask and index reads" : "index reads";
    end
    return instr;
  endfunction

  function issue_instr make_replacer(int kind);
    issue_instr instr;
    case (kind)
      REPLACE_ALU: begin
        instr = make(FU_ALU, EEW_32, 8);
        dst(instr, DST_STEP, pick_dst(1), 0, EEW_32);
        src(instr, 0, SRC_STEP, pick_dst(1), 0, EEW_32);
        instr.note = "replaces, no reads";
      end
      REPLACE_PLAIN: begin
        instr = make(FU_LOAD, EEW_32, 8);
        dst(instr, DST_STEP, pick_dst(1), 0, EEW_32);
        instr.note = "replaces, memory without reads";
      end
      default: begin
        instr = make_job();
        instr.note = {instr.note, ", replaces"};
      end
    endcase
    return instr;
  endfunction

  // Put the kept job at index into ring position pos, behind enough jobs that it still owes reads
  function void place(issue_replace_plan plan, int pos, int index, int lap);
    int earlier;
    if (plan.retired + index < BEAT_FILL) plan.fill = 1'b1;
    earlier = (plan.fill ? BEAT_FILL : 0) + plan.retired + index;
    plan.prefix = ((pos - earlier) % JOB_DEPTH + JOB_DEPTH) % JOB_DEPTH + lap * JOB_DEPTH;
  endfunction

  // Keep every job that can hold a ring place, holes included, within the job depth
  function void fit(issue_replace_plan plan, int owed);
    int room = JOB_DEPTH - owed;
    foreach (plan.replacers[i])
      if (plan.replacers[i] == REPLACE_JOB) begin
        if (room > 0) room--;
        else plan.replacers[i] = REPLACE_ALU;
      end
    plan.behind = urange(0, room);
  endfunction

  // Jobs owed and not dropped, as the model counts them for the job depth
  function int live_jobs(issue_env env);
    int count = 0;
    foreach (env.refm.jobs[i]) begin
      issue_instr job = env.refm.jobs[i];
      if (!job.reset_lost && !job.overflow && job.kill_cycle == NEVER && job.drop_cycle == NEVER
          && job.next_read < job.reads.size())
        count++;
    end
    return count;
  endfunction

  function bit done(issue_instr instr);
    return instr.retire_cycle < NEVER || instr.vcu_kill_cycle < NEVER || instr.forgotten || instr.reset_lost;
  endfunction

  // Wait until every instruction is done and every read and beat is through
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

  // Reset away a stuck round, so that the later rounds still run
  task recover(issue_env env, string why);
    env.sb.fail($sformatf("round %0d: %s, reset to go on", rounds, why));
    stuck_rounds++;
    foreach (env.refm.jobs[i])
      if (env.refm.jobs[i].next_read < env.refm.jobs[i].reads.size())
        $display("cycle %0d: reads owed by %s: %0d of %0d made", env.cycle, env.refm.jobs[i].name(),
                 env.refm.jobs[i].next_read, env.refm.jobs[i].reads.size());
    env.vcu.replace_armed = 1'b0;
    env.vcu.replace_target = null;
    env.vcu.retire_hold_until = -1;
    env.vcu.queue.delete();
    stray_due.delete();
    stray_victim.delete();
    env.mau.hold_low = 1'b0;
    env.mau.ready_pct = 100;
    env.assert_reset(2);
    while (env.reset_left > 0) env.wait_cycles(1);
    $asserton(0, tb_issue.dut);
    env.wait_idle();
  endtask

  task one_round(issue_env env, issue_replace_plan plan);
    issue_instr sent[$];
    issue_instr jobs[$];
    issue_instr kept[$];
    issue_instr dropped[$];
    issue_instr last_replacer;
    bit ok;
    rounds++;
    $display("cycle %0d: round %0d: %s", env.cycle, rounds, plan.describe());

    // Start the job count from reset
    if (plan.reset_first) begin
      env.assert_reset(2);
      while (env.reset_left > 0) env.wait_cycles(1);
    end

    // Prefix through a ready port
    env.mau.hold_low = 1'b0;
    env.mau.ready_pct = 100;
    for (int i = 0; i < plan.prefix; i++) sent.push_back(send(env, filler(), "prefix"));
    settle(env, sent, 40 * plan.prefix + 100, ok);
    if (!ok) begin
      recover(env, "prefix jobs not through");
      return;
    end

    // Hold the port, fill the beat buffer, and let some jobs retire with their reads owed
    if (plan.throttle_pct > 0) env.mau.ready_pct = plan.throttle_pct;
    else env.mau.hold_low = 1'b1;
    if (plan.fill) repeat (BEAT_FILL) sent.push_back(send(env, filler(), "fills the beat buffer"));
    for (int i = 0; i < plan.retired; i++) begin
      issue_instr job = send(env, make_job(), "retires with reads owed");
      sent.push_back(job);
      jobs.push_back(job);
    end
    foreach (sent[i]) env.wait_done(sent[i]);

    // Keep the next jobs in the block for the drops
    env.vcu.retire_hold_until = env.cycle + 100000;
    for (int i = 0; i < plan.kept; i++) begin
      issue_instr job = send(env, make_job(), "kept in the block");
      sent.push_back(job);
      jobs.push_back(job);
      kept.push_back(job);
    end
    env.wait_dispatched(kept[$]);
    env.wait_cycles(urange(3, 6));
    most_owed = max2(most_owed, live_jobs(env));
    $display("cycle %0d: %0d jobs owe reads, %0d since reset", env.cycle, live_jobs(env), allocated);

    // Replace the victims with no retire record, or with a record of another scalar tag
    $assertoff(0, tb_issue.dut);
    foreach (plan.victims[i]) begin
      issue_instr victim = plan.chain && i > 0 && last_replacer != null ? last_replacer : kept[plan.victims[i]];
      issue_instr replacer = make_replacer(plan.replacers[i]);
      int waited = 0;
      if (env.vcu.index_of(victim) < 0) continue;
      env.vcu.replace_target = victim;
      env.vcu.replace_armed = 1'b1;
      if (plan.strays[i]) begin
        stray_due.push_back(replacer);
        stray_victim.push_back(victim);
      end
      sent.push_back(send(env, replacer, $sformatf("replaces %s", victim.name())));
      while (env.vcu.replace_victim != victim && waited < 100) begin
        env.wait_cycles(1);
        waited++;
      end
      if (env.vcu.replace_victim != victim) begin
        recover(env, $sformatf("%s never replaced", victim.name()));
        return;
      end
      env.vcu.replace_victim = null;
      drops++;
      dropped.push_back(victim);
      if (replacer.reads.size() > 0) jobs.push_back(replacer);
      last_replacer = replacer;
      if (plan.gap > 0) env.wait_cycles(plan.gap);
      else if (plan.chain) env.wait_cycles(3);
    end
    env.wait_cycles(1);

    // Note where each drop landed
    foreach (dropped[i]) begin
      issue_instr victim = dropped[i];
      bit owed = victim.next_read < victim.reads.size();
      int pos = slot.exists(victim.seq) ? slot[victim.seq] : -1;
      env.sb.check(victim.drop_cycle < NEVER, $sformatf("model: %s not dropped by its replacement", victim.name()));
      if (owed) owed_drops++;
      if (owed && pos >= 0) positions[pos] = 1'b1;
      $display("cycle %0d: %s dropped in cycle %0d with %0d of %0d reads made, job %s", env.cycle, victim.name(),
               victim.drop_cycle, victim.next_read, victim.reads.size(),
               pos >= 0 ? $sformatf("at ring position %0d", pos) : "after an earlier drop");
    end

    // A flush of the youngest jobs, which joins the holes below it
    if (plan.kill_from >= 0 && plan.kill_from < kept.size() && env.vcu.index_of(kept[plan.kill_from]) >= 0) begin
      env.vcu.force_kill_instr = kept[plan.kill_from];
      env.vcu.force_kill = 1'b1;
      while (env.vcu.force_kill) env.wait_cycles(1);
      $display("cycle %0d: flush from %s", env.cycle, kept[plan.kill_from].name());
    end
    env.vcu.retire_hold_until = env.cycle;
    for (int waited = 0; waited < 6 && dropped.size() > 0 && env.seen_errors[IERR_REPLACE] !== 1'b1; waited++)
      env.wait_cycles(1);
    env.wait_cycles(2);
    $asserton(0, tb_issue.dut);

    // New jobs behind the drops, up to the job depth when asked
    if (plan.full) begin
      int guard = 0;
      while (live_jobs(env) < JOB_DEPTH && guard < 2 * JOB_DEPTH) begin
        issue_instr job = send(env, make_job(), "behind the drops");
        sent.push_back(job);
        jobs.push_back(job);
        env.wait_dispatched(job);
        env.wait_cycles(2);
        guard++;
      end
    end else
      for (int i = 0; i < plan.behind; i++) begin
        issue_instr job = send(env, make_job(), "behind the drops");
        sent.push_back(job);
        jobs.push_back(job);
      end
    foreach (sent[i]) env.wait_dispatched(sent[i]);
    env.wait_cycles(urange(2, 8));
    most_live = max2(most_live, live_jobs(env));
    $display("cycle %0d: %0d jobs owe reads before the port is released", env.cycle, live_jobs(env));

    // Release the port and let every surviving job finish
    env.mau.hold_low = 1'b0;
    env.mau.ready_pct = plan.release_pct;
    settle(env, sent, 4000, ok);
    if (env.seen_errors[IERR_JOB_OVERFLOW] === 1'b1) overflow_rounds++;
    if (!ok) begin
      recover(env, "reads or beats still owed 4000 cycles after the port was released");
      return;
    end

    // Every surviving job made its reads, and none was refused for the job depth
    foreach (jobs[i]) begin
      issue_instr job = jobs[i];
      if (job.drop_cycle < NEVER || job.kill_cycle < NEVER) continue;
      env.sb.check(!job.overflow, $sformatf("%s found the job depth full", job.name()));
      env.sb.check(job.next_read == job.reads.size(), $sformatf("%s made %0d of its %0d reads", job.name(),
                                                                  job.next_read, job.reads.size()));
    end
    if (dropped.size() > 0)
      env.sb.check(env.seen_errors[IERR_REPLACE] === 1'b1, "IERR_REPLACE not set after the drops");
    env.sb.check(env.seen_errors[IERR_JOB_OVERFLOW] !== 1'b1, "IERR_JOB_OVERFLOW set");
    env.wait_idle();
  endtask

  // Stray record in the replacement cycle, for the replaced tag with another scalar tag
  virtual function void drive(issue_env env, ref issue_in_t in);
    for (int i = stray_due.size() - 1; i >= 0; i--) begin
      issue_instr replacer = stray_due[i];
      issue_instr victim = stray_victim[i];
      if (replacer.dispatch_cycle == NEVER || replacer.dispatch_cycle >= env.cycle) continue;
      if (replacer.dispatch_cycle == env.cycle - 1) begin
        if (in.ret_valid) $display("cycle %0d: a record of tag %0d is due, so no stray record", env.cycle, in.ret.tag);
        else begin
          scalar_tag_t stag = scalar_tag_t'(victim.stag + 1);
          while (stag == victim.stag || stag == replacer.stag) stag++;
          in.ret_valid = 1'b1;
          in.ret = random_retire_t();
          in.ret.tag = replacer.tag;
          in.ret.stag = stag;
          env.refm.strays_allowed = 1'b1;
          strays_cycle = env.cycle;
          strays_sent++;
          $display("cycle %0d: retire record tag %0d stag %0d in the replacement of %s", env.cycle, in.ret.tag,
                   in.ret.stag, victim.name());
        end
      end
      stray_due.delete(i);
      stray_victim.delete(i);
    end
  endfunction

  // Ring position of each job from the job count since reset
  virtual function void observe(issue_env env, issue_in_t in, issue_out_t out);
    issue_instr instr = env.vcu.last_dispatched;
    if (strays_cycle == env.cycle) env.refm.strays_allowed = 1'b0;
    if (in.rst_n !== 1'b1) begin
      allocated = 0;
      shifted = 1'b0;
      return;
    end
    if (in.kill_valid || (in.disp_valid && env.vcu.replace_victim != null)) shifted = 1'b1;
    if (in.disp_valid && instr != null && instr.dispatch_cycle == env.cycle && instr.reads.size() > 0) begin
      if (!shifted) slot[instr.seq] = allocated % JOB_DEPTH;
      allocated++;
    end
  endfunction

  virtual function void final_check(issue_env env);
    $display("rounds %0d, drops %0d, %0d of them with reads owed, stray records %0d, stuck rounds %0d", rounds, drops,
             owed_drops, strays_sent, stuck_rounds);
    $display("most jobs owed before the drops %0d, before the release %0d", most_owed, most_live);
    $display("rounds with IERR_JOB_OVERFLOW set: %0d", overflow_rounds);
    $display("ring positions of drops with reads owed: %b", positions);
    env.sb.check(owed_drops > 0, "no drop found reads owed");
    if (sweep) env.sb.check(positions == '1, $sformatf("drops with reads owed missed ring positions: %b", ~positions));
  endfunction
endclass

// The youngest job replaced, over every ring position and from one job owed up to the job depth
class issue_replace_youngest_test extends issue_replace_test;
  `issue_register_test(issue_replace_youngest_test, "replace_youngest")

  virtual function void more_setup(issue_env env);
    sweep = 1'b1;
  endfunction

  virtual function issue_replace_plan make_plan(int round);
    issue_replace_plan plan = new();
    int pos = round % JOB_DEPTH;
    int lap = round / JOB_DEPTH;
    int owed = 1 + (pos * 11 + lap * 7) % (JOB_DEPTH - 1);
    int replacer = round % 3;
    plan.what = "youngest";
    plan.fill = chance(80);
    plan.kept = min2(owed, urange(1, 12));
    plan.retired = owed - plan.kept;
    plan.add_drop(plan.kept - 1, replacer, chance(30));
    fit(plan, owed);
    place(plan, pos, plan.kept - 1, lap);
    return plan;
  endfunction
endclass

// One job in the middle replaced, the oldest owed job among them
class issue_replace_middle_test extends issue_replace_test;
  `issue_register_test(issue_replace_middle_test, "replace_middle")

  virtual function void more_setup(issue_env env);
    sweep = 1'b1;
  endfunction

  virtual function issue_replace_plan make_plan(int round);
    issue_replace_plan plan = new();
    int pos = round % JOB_DEPTH;
    int lap = round / JOB_DEPTH;
    int owed = 2 + (pos * 13 + lap * 5) % (JOB_DEPTH - 2);
    int replacer = (round + 1) % 3;
    int victim;
    plan.what = "middle";
    plan.fill = chance(75);
    plan.kept = min2(owed, urange(2, 14));
    plan.retired = owed - plan.kept;
    victim = round % 4 == 0 ? 0 : urange(0, plan.kept - 2);
    plan.add_drop(victim, replacer, chance(30));
    fit(plan, owed);
    place(plan, pos, victim, lap);
    return plan;
  endfunction
endclass

// Several jobs replaced: runs at the youngest end and in the middle in every drop order,
// alternate jobs, every kept job, a replacement replaced again, and a flush over the holes
class issue_replace_runs_test extends issue_replace_test;
  `issue_register_test(issue_replace_runs_test, "replace_runs")

  virtual function void more_setup(issue_env env);
    sweep = 1'b1;
    total_rounds = 96;
  endfunction

  virtual function issue_replace_plan make_plan(int round);
    issue_replace_plan plan = new();
    int pos = round % JOB_DEPTH;
    int lap = round / JOB_DEPTH;
    int variant = round % 6;
    int owed = 3 + (pos * 7 + lap * 11) % (JOB_DEPTH - 4);
    int length;
    int first;
    int order;
    int youngest;
    plan.fill = chance(75);
    plan.kept = min2(owed, urange(3, 15));
    plan.retired = owed - plan.kept;
    plan.gap = chance(50) ? 0 : urange(1, 5);
    length = urange(2, min2(plan.kept, 5));
    order = urange(0, 2);
    case (variant)
      // Run that ends at the youngest job
      0, 1: begin
        first = plan.kept - length;
        plan.what = "youngest run";
      end
      // Run with live jobs above it
      2: begin
        length = min2(length, plan.kept - 1);
        first = urange(0, plan.kept - 1 - length);
        plan.what = "middle run";
      end
      // Every other job up to the youngest
      3: begin
        first = -1;
        plan.what = "alternate jobs";
        for (int k = plan.kept - 1; k >= 0; k -= 2) plan.add_drop(k, chance(50) ? REPLACE_ALU : REPLACE_PLAIN, chance(25));
      end
      // Every kept job
      4: begin
        first = 0;
        length = plan.kept;
        plan.what = "every kept job";
      end
      // The youngest replaced by a job, which is replaced in turn
      default: begin
        first = -1;
        plan.what = "chained";
        plan.chain = 1'b1;
        for (int k = 0; k < length; k++) plan.add_drop(plan.kept - 1, k < length - 1 ? REPLACE_JOB : urange(0, 2), chance(25));
      end
    endcase
    if (first >= 0)
      for (int k = 0; k < length; k++) begin
        int victim = order == 0 ? first + k : order == 1 ? first + length - 1 - k : -1;
        if (victim < 0) begin
          do victim = first + urange(0, length - 1);
          while (victim inside {plan.victims});
        end
        plan.add_drop(victim, variant == 2 || chance(30) ? REPLACE_JOB : urange(0, 1), chance(25));
      end

    // A flush from a kept job above a middle run joins it with the holes above
    if (variant == 2 && chance(50)) plan.kill_from = urange(first + length, plan.kept - 1);
    fit(plan, owed);

    // Sweep the youngest dropped job over the ring
    youngest = -1;
    foreach (plan.victims[i]) youngest = max2(youngest, plan.victims[i]);
    place(plan, pos, youngest, lap);
    return plan;
  endfunction
endclass

// The port throttled rather than held, with no reset between rounds, so that reads go on while
// jobs are dropped and the drops fall wherever the ring has got to
class issue_replace_throttle_test extends issue_replace_test;
  `issue_register_test(issue_replace_throttle_test, "replace_throttle")

  virtual function void more_setup(issue_env env);
    total_rounds = 80;
  endfunction

  virtual function issue_replace_plan make_plan(int round);
    issue_replace_plan plan = new();
    int owed = urange(1, JOB_DEPTH - 2);
    int drops = 0;
    plan.what = "throttled";
    plan.reset_first = round == 0;
    plan.prefix = urange(0, 9);
    plan.fill = chance(50);
    plan.kept = min2(owed, urange(1, 15));
    plan.retired = owed - plan.kept;
    plan.throttle_pct = urange(5, 40);
    plan.release_pct = chance(50) ? 100 : urange(20, 90);
    plan.gap = chance(50) ? 0 : urange(1, 6);
    for (int k = plan.kept - 1; k >= 0 && drops < 4; k--)
      if (k == plan.kept - 1 || chance(40)) begin
        plan.add_drop(k, urange(0, 2), chance(30));
        drops++;
      end
    fit(plan, owed);
    return plan;
  endfunction
endclass

// Youngest jobs replaced with the ring full, then new jobs behind them until the job depth is
// owed again; none of them may find it full
class issue_replace_full_tail_test extends issue_replace_test;
  `issue_register_test(issue_replace_full_tail_test, "replace_full_tail")

  virtual function void more_setup(issue_env env);
    sweep = 1'b1;
  endfunction

  virtual function issue_replace_plan make_plan(int round);
    issue_replace_plan plan = new();
    int pos = round % JOB_DEPTH;
    int lap = round / JOB_DEPTH;
    int length;
    plan.what = "youngest with the ring full";
    plan.full = 1'b1;
    plan.kept = urange(1, 12);
    plan.retired = JOB_DEPTH - plan.kept;
    length = urange(1, min2(plan.kept, 4));
    plan.gap = chance(50) ? 0 : urange(1, 4);
    for (int k = 0; k < length; k++) plan.add_drop(plan.kept - 1 - k, urange(0, 1), chance(25));
    place(plan, pos, plan.kept - 1, lap);
    return plan;
  endfunction
endclass

// A job in the middle replaced with the ring full, then new jobs behind it until the job depth
// is owed again. The dropped job owes no reads, so it does not count towards the depth.
class issue_replace_full_middle_test extends issue_replace_test;
  `issue_register_test(issue_replace_full_middle_test, "replace_full_middle")

  // A refused job stalls its round, so the round's own limit resets it before the watchdog and
  // every later round still runs
  virtual function void more_setup(issue_env env);
    sweep = 1'b1;
    env.knobs.stall_cycles = 6000;
    env.knobs.max_errors = 4000;
    env.sb.max_printed = 40;
  endfunction

  virtual function issue_replace_plan make_plan(int round);
    issue_replace_plan plan = new();
    int pos = round % JOB_DEPTH;
    int lap = round / JOB_DEPTH;
    int victim;
    plan.what = "middle with the ring full";
    plan.full = 1'b1;
    plan.kept = urange(2, 12);
    plan.retired = JOB_DEPTH - plan.kept;
    victim = urange(0, plan.kept - 2);
    plan.add_drop(victim, urange(0, 1), chance(25));
    place(plan, pos, victim, lap);
    return plan;
  endfunction
endclass
