// Drop tests

// Memory instructions that owe operand reads, dropped by dispatches that replace them with no
// retire record or with a record of another scalar tag, in runs and next to kills, while the
// operand port stalls for long and short stretches and the job ring wraps many times
class issue_random_drops_test extends issue_random_mix_test;
  `issue_register_test(issue_random_drops_test, "random_drops")

  // Ring fill that holds dispatch: jobs owed and the holes still in the ring, or jobs owed only
  bit count_holes = 1'b1;

  // Operand port stall: cycles left and the ring fill that ends a long one
  int stall_left;
  int stall_target;
  bit overflow_on;
  bit overflow_allowed;

  // Replacements, the kill that follows one, and the record of its replacement cycle
  int run_left;
  int armed_at = -1;
  int flush_want;
  int trap_want;
  issue_instr victim;
  issue_instr replacer;
  int replaced_at = -100;
  issue_instr kill_first;
  int kill_at = NEVER;
  bit forged_now;
  int quiet_until = -1;
  bit asserts_off;
  bit overflow_seen;

  // Jobs in ring order, from the oldest that still owes reads
  issue_instr ring[$];
  int last_order = -1;

  // Counts
  int long_stalls;
  int short_stalls;
  int overflow_stalls;
  int stalls_at_target;
  int capped_cycles;
  int most_owed;
  int most_fill;
  int ring_jobs;
  int drop_runs;
  int drops;
  int hole_drops;
  int foreign_records;
  int other_records;
  int kills_after_drop;
  int kills_across;
  int kills_above;
  int longest_hole_run;

  virtual function void configure(issue_env env);
    int count;
    env.knobs.num_instrs = $value$plusargs("INSTRS=%d", count) ? count : 5000;
    env.knobs.max_cycles = 40 * env.knobs.num_instrs + 20000;
    env.knobs.irq_pm = 0;
    overflow_allowed = chance(50);
    configure_more(env);
  endfunction

  virtual function void configure_more(issue_env env);
    env.knobs.weight_load = urange(6, 10);
    env.knobs.weight_store = urange(4, 10);
    env.knobs.weight_arith = urange(1, 4);
    env.knobs.weight_width = 1;
    env.knobs.weight_perm = 1;
    env.knobs.weight_end = urange(1, 2);
    env.knobs.masked_pct = urange(40, 80);
    env.knobs.segment_pct = urange(0, 30);
    env.knobs.vstart_pct = urange(0, 20);
    env.knobs.empty_pct = urange(0, 5);
    env.knobs.dispatch_gap_pct = urange(0, 20);
    env.knobs.phantom_pct = urange(20, 60);
    env.knobs.opnd_ready_pct = urange(40, 100);
    env.knobs.replace_pm = urange(15, 50);
    env.knobs.replace_run_max = urange(2, 6);
    env.knobs.foreign_record_pct = urange(20, 60);
    env.knobs.kill_after_replace_pct = urange(30, 70);
    env.knobs.opnd_stall_pm = urange(4, 15);
    env.knobs.opnd_stall_long_pct = urange(30, 60);
    flush_want = urange(5, 25);
    trap_want = urange(0, 8);
    notices(env);
    $display("drop knobs: replace %0d run %0d foreign %0d%% kill after %0d%% stall %0d long %0d%% flush %0d trap %0d",
             env.knobs.replace_pm, env.knobs.replace_run_max, env.knobs.foreign_record_pct,
             env.knobs.kill_after_replace_pct, env.knobs.opnd_stall_pm, env.knobs.opnd_stall_long_pct, flush_want,
             trap_want);
  endfunction

  // Keep kills and traps off while a replacing dispatch is armed, so that no kill names it in its
  // dispatch stage, where it would meet the old instruction of its tag
  function void notices(issue_env env);
    env.knobs.flush_pm = env.vcu.replace_armed ? 0 : flush_want;
    env.knobs.trap_pm = env.vcu.replace_armed ? 0 : trap_want;
  endfunction

  static function bit owes(issue_instr job);
    return !job.reset_lost && !job.overflow && job.kill_cycle == NEVER && job.drop_cycle == NEVER
        && job.next_read < job.reads.size();
  endfunction

  // Killed or dropped with reads left
  static function bit hole(issue_instr job);
    return !job.reset_lost && (job.kill_cycle < NEVER || job.drop_cycle < NEVER) && job.next_read < job.reads.size();
  endfunction

  function int owed_jobs(issue_env env);
    int count = 0;
    foreach (env.refm.jobs[i]) count += int'(owes(env.refm.jobs[i]));
    return count;
  endfunction

  // Entry that the VCU takes as the victim of a replacing dispatch in the next cycle
  function issue_instr next_victim(issue_env env);
    issue_instr found = null;
    foreach (env.vcu.entries[i])
      if (env.vcu.entries[i].dispatch_cycle < env.cycle - 1 && env.vcu.entries[i].vcu_stop == NEVER)
        found = env.vcu.entries[i];
    return found;
  endfunction

  virtual task run(issue_env env);
    super.run(env);
    env.wait_idle();
    if (asserts_off) $asserton(0, tb_issue.dut);
  endtask

  // Note a replacing dispatch of this cycle before anything else is decided, and now and then aim
  // a kill at it that starts older than its victim
  function void note_replacement(issue_env env);
    int t = env.cycle;
    issue_instr older[$];
    victim = env.vcu.replace_victim;
    replacer = env.vcu.last_dispatched;
    env.vcu.replace_victim = null;
    replaced_at = t;
    quiet_until = max2(quiet_until, t + 8);
    drops++;
    if (run_left > 0) run_left--;
    notices(env);
    foreach (env.vcu.entries[i]) if (env.vcu.entries[i].order < victim.order) older.push_back(env.vcu.entries[i]);
    kill_first = null;
    if (chance(env.knobs.kill_after_replace_pct)) begin
      if (older.size() > 0) kill_first = chance(50) ? older[$] : older[urange(0, older.size() - 1)];
      kill_at = t + urange(0, 5);
    end
    if (drops % 25 == 0)
      $display("cycle %0d: %0d drops, %0d with reads left, %0d records of another scalar tag, %0d kills across a hole",
               t, drops, hole_drops, foreign_records, kills_across);
  endfunction

  virtual function void drive(issue_env env, ref issue_in_t in);
    int t = env.cycle;
    int owed = owed_jobs(env);
    int fill;
    issue_instr staged = env.vcu.last_dispatched;
    if (in.disp_valid && staged != null && staged.dispatch_cycle == t && staged.reads.size() > 0) owed++;
    most_owed = max2(most_owed, owed);

    // Jobs that hold a place in the ring, the staged ones and this cycle's dispatch included
    fill = owed;
    if (count_holes) begin
      fill = ring.size() + int'(in.disp_valid && staged != null && staged.dispatch_cycle == t && staged.reads.size() > 0);
      foreach (env.refm.jobs[i]) fill += int'(!env.refm.jobs[i].joined && owes(env.refm.jobs[i]));
    end
    most_fill = max2(most_fill, fill);
    if (env.vcu.replace_victim != null) note_replacement(env);

    // Start a stall of the operand port now and then
    if (stall_left == 0 && urange(0, 999) < env.knobs.opnd_stall_pm) begin
      if (chance(env.knobs.opnd_stall_long_pct)) begin
        stall_left = urange(150, 600);
        stall_target = chance(50) ? JOB_DEPTH : urange(JOB_DEPTH / 2, JOB_DEPTH - 1);
        overflow_on = overflow_allowed && env.vcu.generated > env.knobs.num_instrs / 2 && ring_holes() == 0
            && !env.vcu.replace_armed && replaced_at < t - 1 && chance(40);
        if (overflow_on) begin
          stall_left = urange(400, 800);
          stall_target = NEVER;
          overflow_stalls++;
        end
        long_stalls++;
        $display("cycle %0d: operand port held for up to %0d cycles%s, %0d jobs owed, %0d places taken", t,
                 stall_left, overflow_on ? " past a full ring" : $sformatf(" or until %0d places are taken", stall_target),
                 owed, fill);
      end else begin
        stall_left = urange(1, 12);
        stall_target = NEVER;
        short_stalls++;
      end
    end
    if (stall_left > 0) begin
      if (fill >= stall_target) begin
        stall_left = 0;
        stalls_at_target++;
      end else begin
        in.opnd_ready = 1'b0;
        stall_left--;
      end
    end
    if (stall_left == 0 && overflow_on) begin
      overflow_on = 1'b0;
      quiet_until = max2(quiet_until, t + 8);
    end

    // Hold dispatch at a full ring unless an overflow is wanted
    env.vcu.dispatch_off = !overflow_on && fill >= JOB_DEPTH;
    capped_cycles += int'(env.vcu.dispatch_off);

    // A record of another scalar tag for the replaced tag in the replacement cycle
    if (replaced_at == t - 1 && !in.ret_valid && chance(env.knobs.foreign_record_pct)) begin
      int stag = foreign_stag(env);
      if (stag >= 0) begin
        in.ret_valid = 1'b1;
        in.ret = random_retire_t();
        in.ret.tag = victim.tag;
        in.ret.stag = scalar_tag_t'(stag);
        env.refm.strays_allowed = 1'b1;
        forged_now = 1'b1;
        foreign_records++;
      end
    end

    // Forget a kill whose first instruction has left the VCU
    if (env.vcu.force_kill && (env.vcu.force_kill_instr == null || env.vcu.index_of(env.vcu.force_kill_instr) < 0)) begin
      env.vcu.force_kill = 1'b0;
      env.vcu.force_kill_instr = null;
    end
    if (kill_at <= t && !env.vcu.replace_armed && !env.vcu.force_kill) begin
      kill_at = NEVER;
      aim_kill(env);
    end

    // Replacing dispatches, in runs
    if (env.vcu.replace_armed) begin
      if (t - armed_at > 40) begin
        env.vcu.replace_armed = 1'b0;
        run_left = 0;
        notices(env);
      end
    end else if (!env.vcu.force_kill && kill_at == NEVER && !overflow_on) begin
      if (run_left == 0 && urange(0, 999) < env.knobs.replace_pm) begin
        run_left = urange(1, env.knobs.replace_run_max);
        drop_runs++;
      end
      if (run_left > 0) begin
        issue_instr next = next_victim(env);
        if (next != null && (owes(next) || chance(25))) begin
          env.vcu.replace_armed = 1'b1;
          armed_at = t;
          notices(env);
        end
      end
    end
  endfunction

  // A scalar tag that no instruction of the replaced tag has: another live instruction's, or an
  // old one below the victim's
  function int foreign_stag(issue_env env);
    for (int tries = 0; tries < 8; tries++) begin
      int stag;
      bit taken = 1'b0;
      if (chance(50) && env.vcu.entries.size() > 0)
        stag = int'(env.vcu.entries[urange(0, env.vcu.entries.size() - 1)].stag);
      else stag = (int'(victim.stag) - urange(1, 24)) & ((1 << $bits(scalar_tag_t)) - 1);
      if (scalar_tag_t'(stag) == victim.stag) continue;
      foreach (env.refm.instrs[i])
        if (env.refm.instrs[i].tag == victim.tag && env.refm.instrs[i].stag == scalar_tag_t'(stag)) taken = 1'b1;
      if (!taken) return stag;
    end
    return -1;
  endfunction

  // Kill from an instruction older than the victim, so that the kill spans its hole, or else from
  // the replacing instruction
  function void aim_kill(issue_env env);
    issue_instr first = null;
    if (kill_first != null && env.vcu.index_of(kill_first) >= 0) first = kill_first;
    else if (replacer != null && env.vcu.index_of(replacer) >= 0) first = replacer;
    if (first == null) return;
    env.vcu.force_kill_instr = first;
    env.vcu.force_kill = 1'b1;
    kills_after_drop++;
  endfunction

  virtual function void observe(issue_env env, issue_in_t in, issue_out_t out);
    int t = env.cycle;
    if (forged_now) begin
      env.refm.strays_allowed = 1'b0;
      forged_now = 1'b0;
    end

    // The replacement cycle
    if (replaced_at == t - 1 && victim != null) begin
      env.sb.check(victim.drop_cycle == t || victim.reset_lost,
                   $sformatf("model: %s was not dropped by %s", victim.name(), replacer.name()));
      if (victim.drop_cycle == t && hole(victim)) hole_drops++;
      if (in.ret_valid && in.ret.tag != victim.tag) other_records++;
    end

    follow_ring(env, in);

    // Say what the ring held when the overflow bit rises with no overflow called for
    if (in.rst_n === 1'b1 && out.err_status[IERR_JOB_OVERFLOW] === 1'b1 && !overflow_seen) begin
      overflow_seen = 1'b1;
      if (!env.refm.expected_errors[IERR_JOB_OVERFLOW])
        $display("cycle %0d: IERR_JOB_OVERFLOW set with %0d instructions owing reads, the newest included, and %0d holes in the ring: %s",
                 t, owed_jobs(env), ring_holes(), ring_text());
    end

    // Assertions stay off around each bad input
    begin
      bit quiet = env.vcu.replace_armed || overflow_on || t < quiet_until;
      if (quiet && !asserts_off) $assertoff(0, tb_issue.dut);
      if (!quiet && asserts_off) $asserton(0, tb_issue.dut);
      asserts_off = quiet;
    end
  endfunction

  // Follow the ring in join order, with its holes and the kills that span them
  function void follow_ring(issue_env env, issue_in_t in);
    int t = env.cycle;
    int run = 0;
    int first_killed = -1;
    foreach (env.refm.instrs[i]) begin
      issue_instr instr = env.refm.instrs[i];
      if (instr.joined && instr.order > last_order) begin
        last_order = instr.order;
        if (instr.reads.size() > 0 && !instr.overflow) begin
          ring.push_back(instr);
          ring_jobs++;
        end
      end
    end
    while (ring.size() > 0 && !owes(ring[0])) void'(ring.pop_front());
    foreach (ring[k]) begin
      run = hole(ring[k]) ? run + 1 : 0;
      longest_hole_run = max2(longest_hole_run, run);
      if (first_killed < 0 && ring[k].kill_cycle == t && hole(ring[k])) first_killed = k;
    end
    if (env.trace) $display("%0d: ring %s", t, ring_text());
    if (in.kill_valid && first_killed >= 0) begin
      bit across = 1'b0;
      bit above = 1'b0;
      foreach (ring[k])
        if (hole(ring[k]) && ring[k].gone_cycle() < t) begin
          if (k > first_killed) across = 1'b1;
          else above = 1'b1;
        end
      kills_across += int'(across);
      kills_above += int'(above);
    end

    // The block takes killed jobs and holes at the young end back at once, and other holes only
    // when its read head passes them
    if (in.kill_valid) while (ring.size() > 0 && hole(ring[$])) void'(ring.pop_back());
  endfunction

  function int ring_holes();
    int holes = 0;
    foreach (ring[k]) holes += int'(hole(ring[k]));
    return holes;
  endfunction

  // Jobs from the oldest that owes reads: tag and reads made, x for a kill, d for a drop
  function string ring_text();
    string text = $sformatf("%0d jobs:", ring.size());
    foreach (ring[k])
      text = {text, $sformatf(" %0d/%0d%s", ring[k].tag, ring[k].reads.size() - ring[k].next_read,
                              ring[k].kill_cycle < NEVER ? "x" : ring[k].drop_cycle < NEVER ? "d" : "")};
    return text;
  endfunction

  virtual function void final_check(issue_env env);
    int overflowed = 0;
    foreach (env.vcu.all[i]) begin
      issue_instr instr = env.vcu.all[i];
      overflowed += int'(instr.overflow);
      if (instr.joined && !instr.reset_lost && !instr.overflow && instr.kill_cycle == NEVER
          && instr.drop_cycle == NEVER && instr.next_read != instr.reads.size()) begin
        env.sb.fail($sformatf("%s made %0d of its %0d reads", instr.name(), instr.next_read, instr.reads.size()));
      end
    end
    $display("ring: %0d jobs (%0d wraps), most owed %0d, most places taken %0d, cycles with dispatch held at a full ring %0d, overflowed %0d",
             ring_jobs, ring_jobs / JOB_DEPTH, most_owed, most_fill, capped_cycles, overflowed);
    $display("stalls: %0d long (%0d ended at their target, %0d past a full ring), %0d short", long_stalls,
             stalls_at_target, overflow_stalls, short_stalls);
    $display("drops: %0d in %0d runs, %0d with reads left, longest run of holes %0d", drops, drop_runs, hole_drops,
             longest_hole_run);
    $display("replacement cycles: %0d records of another scalar tag for the replaced tag, %0d records of another tag",
             foreign_records, other_records);
    $display("kills: %0d aimed after a drop, %0d across a hole, %0d above one", kills_after_drop, kills_across,
             kills_above);
    env.sb.check(overflowed == 0 || overflow_stalls > 0, "model: an overflow that no stall asked for");
    env.sb.check(ring_jobs >= 20 * JOB_DEPTH, $sformatf("only %0d jobs through the ring", ring_jobs));
    env.sb.check(most_fill >= JOB_DEPTH - 1, $sformatf("at most %0d places of the ring taken at once", most_fill));
    env.sb.check(hole_drops >= 40, $sformatf("only %0d drops with reads left", hole_drops));
    env.sb.check(longest_hole_run >= 3, $sformatf("longest run of holes %0d", longest_hole_run));
    env.sb.check(foreign_records >= 10, $sformatf("only %0d records of another scalar tag", foreign_records));
    env.sb.check(kills_across >= 10, $sformatf("only %0d kills across a hole", kills_across));
  endfunction
endclass

// The same traffic, with dispatch held only when JOB_DEPTH instructions owe reads, so that holes
// left by drops can still be in the ring when it is full
class issue_random_drops_full_test extends issue_random_drops_test;
  `issue_register_test(issue_random_drops_full_test, "random_drops_full")

  virtual function void configure(issue_env env);
    count_holes = 1'b0;
    super.configure(env);
  endfunction
endclass
