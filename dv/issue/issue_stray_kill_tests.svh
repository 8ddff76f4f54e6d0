// Stray records beside kills of owed jobs

// Memory instructions wait with their reads owed behind a held operand port and a full beat buffer.
// In cycle t a kill names a youngest suffix of them, and a retire record arrives with the tag of the
// oldest killed one and a scalar tag that no instruction of that tag has. The record names no
// instruction and is ignored, and the killed ones make no read from t + 1. New memory instructions
// join in cycle t, or one to three cycles after it. Once the port is released every other
// instruction's reads must be made exactly once and in program order. The youngest waiting
// instruction is swept over every ring position (the count of memory instructions that owed reads
// since reset, modulo JOB_DEPTH) on two laps.
class issue_ring_stray_kill_test extends issue_hole_test;
  `issue_register_test(issue_ring_stray_kill_test, "ring_stray_kill")

  localparam int PLAN_THREE = 0;
  localparam int PLAN_FOUR = 1;
  localparam int PLAN_MIXED = 2;
  localparam int KILL_LEAD = 2;

  typedef struct {
    int kind;
    int pos;
    int slot;
    int lap;
    int waiting;
    int killed;
    int retired;
    bit share_tag;
    int join_first;
    int joiners;
    int more;
    int release_pct;
  } stray_plan_t;

  string plan_names[3] = '{"three waiting", "four waiting", "mixed"};
  string variant_names[5] = '{"a", "b", "c", "d", "e"};

  // Round state
  stray_plan_t plan;
  issue_instr owing[$];
  issue_instr victims[$];
  issue_instr joiners[$];
  issue_instr shared;
  int kill_at = -1;
  bit kill_sent;
  int round_first;
  int allocated;
  int ring_index[int];
  vcu_tag_t beat_tags[$];
  logic [VLEN-1:0] beat_data[$];
  bit hit[5];

  // Variant counts
  int hits[5];
  int fails[5];
  int a_joins[3];
  int e_killed[5];
  int e_retired[2];
  int e_shared;
  int e_gaps[4];
  bit [JOB_DEPTH-1:0] e_positions[2];

  virtual task run(issue_env env);
    for (int slot = 0; slot < 2; slot++)
      for (int pos = 0; pos < JOB_DEPTH; pos++) begin
        for (int offset = 0; offset < 3; offset++) one_round(env, make_plan(PLAN_THREE, pos, slot, offset));
        one_round(env, make_plan(PLAN_FOUR, pos, slot, 0));
        for (int k = 0; k < 2; k++) one_round(env, make_plan(PLAN_MIXED, pos, slot, k));
      end
    restart(env);
    env.wait_idle();
  endtask

  // Shape of one round; the youngest waiting instruction sits at ring position pos
  function stray_plan_t make_plan(int kind, int pos, int slot, int index);
    stray_plan_t p;
    int need;
    p.kind = kind;
    p.pos = pos;
    p.slot = slot;
    p.killed = 1;
    p.retired = 0;
    p.share_tag = 1'b0;
    p.joiners = 1;
    p.more = 0;
    p.release_pct = chance(50) ? 100 : urange(30, 90);
    case (kind)
      PLAN_THREE: begin
        p.waiting = 3;
        p.join_first = index;
      end
      PLAN_FOUR: begin
        p.waiting = 4;
        p.join_first = 1;
        p.more = 3;
      end
      default: begin
        p.killed = 1 + (pos + 2 * slot + index) % 4;
        p.retired = (pos + slot + index) % 2 == 1 ? urange(1, 4) : 0;
        p.waiting = p.killed + (p.retired > 0 ? urange(0, 3) : urange(1, 3));
        p.share_tag = p.retired > 0 && chance(50);
        p.join_first = 1 + (pos + slot + 2 * index) % 3;
        p.joiners = urange(1, 3);
        p.more = urange(0, 2);
      end
    endcase

    // Three beat buffer loads, the retired jobs and the waiting ones must fit before the youngest
    need = BEAT_DEPTH - 1 + p.retired + p.waiting;
    p.lap = slot + (pos < need ? 1 : 0);
    return p;
  endfunction

  function string plan_text(stray_plan_t p);
    string text = $sformatf("%s, youngest waiting at ring position %0d lap %0d, %0d waiting, %0d killed", plan_names[p.kind],
                            p.pos, p.lap, p.waiting, p.killed);
    if (p.retired > 0)
      text = {text, $sformatf(", %0d retired with reads owed%s", p.retired,
                              p.share_tag ? ", the last with the oldest killed one's tag" : "")};
    text = {text, $sformatf(", %0d joining from %s", p.joiners,
                            p.join_first == 0 ? "cycle t" : $sformatf("t + %0d", p.join_first))};
    if (p.more > 0) text = {text, $sformatf(", %0d more later", p.more)};
    return {text, p.release_pct < 100 ? $sformatf(", released at %0d%%", p.release_pct) : ""};
  endfunction

  function issue_instr make_alu();
    issue_instr instr = make(FU_ALU, EEW_32, 8);
    dst(instr, DST_STEP, pick_dst(1), 0, EEW_32);
    src(instr, 0, SRC_STEP, pick_dst(1), 0, EEW_32);
    return instr;
  endfunction

  function int position_of(issue_instr instr);
    return ring_index.exists(instr.seq) ? ring_index[instr.seq] : -1;
  endfunction

  task one_round(issue_env env, stray_plan_t round_plan);
    int youngest = round_plan.pos + JOB_DEPTH * round_plan.lap;
    int prefix = youngest - (BEAT_DEPTH - 1) - round_plan.retired - round_plan.waiting;
    int dispatch_at[$];
    issue_instr block[$];
    issue_instr fill[$];
    bit ok;

    rounds++;
    restart(env);
    plan = round_plan;
    owing.delete();
    victims.delete();
    joiners.delete();
    shared = null;
    kill_at = -1;
    kill_sent = 1'b0;
    hit = '{default: 1'b0};
    ring_index.delete();
    round_first = env.vcu.all.size();
    $display("cycle %0d: round %0d: %s", env.cycle, rounds, plan_text(plan));
    set_position(env, prefix);
    beat_tags.delete();
    beat_data.delete();

    // Fill the beat buffer behind the held port
    env.mau.hold_low = 1'b1;
    repeat (BEAT_DEPTH) begin
      issue_instr load = send(env, mask_load(), "fills the beat buffer");
      fill.push_back(load);
      owing.push_back(load);
    end
    wait_all(env, fill);

    // Jobs that retire with reads owed
    for (int i = 0; i < plan.retired; i++) owing.push_back(send_job(env, "retires with reads owed"));
    wait_all(env, owing);

    // Step the tags round so that the oldest killed one gets the tag of the last retired job
    if (plan.share_tag) begin
      issue_instr alus[$];
      int steps = (NUM_ENTRIES - 1 - (plan.waiting - plan.killed)) % NUM_ENTRIES;
      shared = owing[$];
      for (int i = 0; i < steps; i++) alus.push_back(quiet_send(env, make_alu(), "steps the tags"));
      wait_all(env, alus);
    end

    // Jobs kept in the block, the youngest of which are killed
    env.vcu.retire_hold_until = HOLD_FOREVER;
    for (int i = 0; i < plan.waiting; i++) begin
      bit doomed = i >= plan.waiting - plan.killed;
      issue_instr job = send_job(env, doomed ? "killed with a stray record" : "kept in the block");
      block.push_back(job);
      owing.push_back(job);
      if (doomed) victims.push_back(job);
    end
    env.wait_dispatched(block[$]);
    env.wait_cycles(4);
    env.sb.check(owed_jobs(env) == plan.retired + plan.waiting,
                 $sformatf("round %0d: %0d instructions owe reads before the kill, want %0d", rounds, owed_jobs(env),
                           plan.retired + plan.waiting));
    env.sb.check(position_of(block[$]) == youngest,
                 $sformatf("round %0d: youngest waiting job is number %0d since reset, want %0d", rounds,
                           position_of(block[$]), youngest));
    if (shared != null)
      env.sb.check(shared.tag == victims[0].tag,
                   $sformatf("round %0d: %s and %s do not share a tag", rounds, shared.name(), victims[0].name()));

    // Kill and stray record in cycle kill_at, new jobs dispatched around it
    kill_at = env.cycle + KILL_LEAD;
    for (int j = 0; j < plan.joiners; j++) dispatch_at.push_back(kill_at + plan.join_first - 1 + j);
    while (env.cycle <= dispatch_at[$]) begin
      foreach (dispatch_at[j])
        if (env.cycle == dispatch_at[j]) begin
          issue_instr job = send_job(env, $sformatf("joins in cycle t + %0d", plan.join_first + j));
          joiners.push_back(job);
          owing.push_back(job);
        end
      env.wait_cycles(1);
    end
    while (env.cycle <= kill_at + 1) env.wait_cycles(1);
    foreach (joiners[j]) begin
      wait_joined(env, joiners[j]);
      env.sb.check(joiners[j].dispatch_cycle == dispatch_at[j],
                   $sformatf("round %0d: %s dispatched in cycle %0d, want %0d", rounds, joiners[j].name(),
                             joiners[j].dispatch_cycle, dispatch_at[j]));
    end
    env.sb.check(kill_sent, $sformatf("round %0d: no kill in cycle %0d", rounds, kill_at));

    // More jobs after a pause, still behind the held port
    if (plan.more > 0) begin
      env.wait_cycles(urange(2, 5));
      for (int i = 0; i < plan.more; i++) owing.push_back(send_job(env, "after the kill"));
    end
    foreach (owing[i]) wait_joined(env, owing[i]);
    env.wait_cycles(urange(3, 6));

    // Release the port and retirement
    env.mau.hold_low = 1'b0;
    env.mau.ready_pct = plan.release_pct;
    env.vcu.retire_hold_until = -1;
    settle(env, owing, SETTLE_CYCLES, ok);
    env.mau.ready_pct = 100;
    if (!ok) env.sb.fail($sformatf("round %0d: reads or beats still owed %0d cycles after the release", rounds,
                                   SETTLE_CYCLES));
    foreach (owing[i]) begin
      issue_instr job = owing[i];
      if (job.kill_cycle < NEVER) begin
        env.sb.check(job.next_read == 0, $sformatf("model: killed %s made %0d reads", job.name(), job.next_read));
        continue;
      end
      env.sb.check(!job.overflow, $sformatf("round %0d: %s found the job depth full", rounds, job.name()));
      env.sb.check(job.next_read == job.reads.size(),
                   $sformatf("round %0d: %s made %0d of its %0d reads", rounds, job.name(), job.next_read,
                             job.reads.size()));
    end
    compare_beats(env);
    env.sb.check(env.seen_errors == '0, $sformatf("round %0d: error status %b, want none", rounds, env.seen_errors));

    // Verdict and variant counts
    foreach (hit[v]) hits[v] += int'(hit[v]);
    if (env.sb.errors != errors_before) begin
      string which = "";
      failed_rounds++;
      foreach (hit[v])
        if (hit[v]) begin
          fails[v]++;
          which = {which, " ", variant_names[v]};
        end
      $display("cycle %0d: round %0d failed (variants%s): %s", env.cycle, rounds, which == "" ? " none" : which,
               plan_text(plan));
    end else $display("cycle %0d: round %0d passed, %0d beats in order", env.cycle, rounds, beat_tags.size());
  endtask

  // Beats in program order: every read of every instruction that was not killed
  function void compare_beats(issue_env env);
    vcu_tag_t want_tags[$];
    vreg_t want_regs[$];
    issue_instr want_instrs[$];
    issue_instr ordered[$] = owing;
    ordered.sort() with (item.order);
    foreach (ordered[i]) begin
      if (ordered[i].kill_cycle < NEVER) continue;
      foreach (ordered[i].reads[r]) begin
        want_tags.push_back(ordered[i].tag);
        want_regs.push_back(ordered[i].reads[r]);
        want_instrs.push_back(ordered[i]);
      end
    end
    for (int b = 0; b < max2(want_tags.size(), beat_tags.size()); b++) begin
      if (b >= beat_tags.size()) begin
        env.sb.fail($sformatf("round %0d: %0d beats taken, want %0d; first missing is v%0d for %s", rounds,
                              beat_tags.size(), want_tags.size(), want_regs[b], want_instrs[b].name()));
        return;
      end
      if (b >= want_tags.size()) begin
        env.sb.fail($sformatf("round %0d: %0d beats taken, want %0d; first extra is tag %0d", rounds, beat_tags.size(),
                              want_tags.size(), beat_tags[b]));
        return;
      end
      if (beat_tags[b] != want_tags[b] || beat_data[b] !== env.rf.value[want_regs[b]]) begin
        env.sb.fail($sformatf("round %0d: beat %0d of %0d is tag %0d, want tag %0d v%0d for %s", rounds, b + 1,
                              want_tags.size(), beat_tags[b], want_tags[b], want_regs[b], want_instrs[b].name()));
        return;
      end
    end
  endfunction

  // A scalar tag that no instruction of the tag has had since the round began, and no live one has
  function scalar_tag_t foreign_stag(issue_env env, vcu_tag_t tag, scalar_tag_t from);
    scalar_tag_t stag = scalar_tag_t'(from + 1);
    bit taken;
    do begin
      taken = 1'b0;
      for (int i = round_first; i < env.vcu.all.size(); i++)
        if (env.vcu.all[i].tag == tag && env.vcu.all[i].dispatch_cycle < NEVER && env.vcu.all[i].stag == stag)
          taken = 1'b1;
      foreach (env.refm.instrs[i])
        if (env.refm.instrs[i].stag == stag && (env.refm.instrs[i].tag == tag || !env.refm.instrs[i].dead(env.cycle)))
          taken = 1'b1;
      foreach (env.vcu.entries[i]) if (env.vcu.entries[i].stag == stag) taken = 1'b1;
      if (taken) stag++;
    end while (taken);
    return stag;
  endfunction

  // Put the kill and the stray record on the port. The model's flush would hold dispatch for its drain
  // window, so the kill is sent here and the VCU model's entries follow it.
  virtual function void drive(issue_env env, ref issue_in_t in);
    logic [NUM_ENTRIES-1:0] mask = '0;
    super.drive(env, in);
    if (env.cycle != kill_at || victims.size() == 0) return;
    if (in.kill_valid || in.ret_valid) begin
      env.sb.fail($sformatf("round %0d: the VCU sends a kill or a record of its own in cycle %0d", rounds, env.cycle));
      return;
    end
    foreach (victims[i]) begin
      int index = env.vcu.index_of(victims[i]);
      mask[victims[i].tag] = 1'b1;
      if (index >= 0) env.vcu.entries.delete(index);
      victims[i].vcu_kill_cycle = env.cycle;
      foreach (env.fus[f]) env.fus[f].notice_kill(victims[i], env.cycle);
      env.vcu.killed_instrs++;
    end
    env.vcu.kills_sent++;
    in.kill_valid = 1'b1;
    in.kill_mask = mask;
    in.ret_valid = 1'b1;
    in.ret = random_retire_t();
    in.ret.tag = victims[0].tag;
    in.ret.stag = foreign_stag(env, victims[0].tag, victims[0].stag);
    env.refm.strays_allowed = 1'b1;
    kill_sent = 1'b1;
    $display("cycle %0d: kill %b of %0d youngest, record tag %0d scalar tag %0d, %s has %0d", env.cycle, mask,
             victims.size(), in.ret.tag, in.ret.stag, victims[0].name(), victims[0].stag);
  endfunction

  virtual function void observe(issue_env env, issue_in_t in, issue_out_t out);
    issue_instr instr = env.vcu.last_dispatched;
    super.observe(env, in, out);

    // Ring index of every job since reset, and the beats taken
    if (in.rst_n !== 1'b1) begin
      allocated = 0;
      return;
    end
    if (in.disp_valid && instr != null && instr.dispatch_cycle == env.cycle && instr.reads.size() > 0)
      ring_index[instr.seq] = allocated++;
    if (out.opnd_valid === 1'b1 && in.opnd_ready === 1'b1) begin
      beat_tags.push_back(out.opnd.tag);
      beat_data.push_back(out.opnd.data);
    end
    if (env.cycle == kill_at && kill_sent) check_kill(env);
  endfunction

  static function bit same(int got[$], int want[$]);
    if (got.size() != want.size()) return 1'b0;
    foreach (got[i]) if (got[i] != want[i]) return 1'b0;
    return 1'b1;
  endfunction

  // The model kills exactly the named jobs and frees nothing for the record
  function void check_kill(issue_env env);
    int positions[$];
    int young;
    env.refm.strays_allowed = 1'b0;
    foreach (victims[i])
      env.sb.check(victims[i].kill_cycle == env.cycle && victims[i].free_cycle == NEVER && victims[i].drop_cycle == NEVER,
                   $sformatf("model: %s not killed alone by the broadcast of cycle %0d (%s)", victims[i].name(),
                             env.cycle, env.refm.fate(victims[i])));
    foreach (owing[i]) begin
      bit named = 1'b0;
      foreach (victims[k]) if (victims[k] == owing[i]) named = 1'b1;
      if (named) continue;
      env.sb.check(owing[i].kill_cycle != env.cycle && owing[i].free_cycle != env.cycle,
                   $sformatf("model: %s is %s by the kill or the stray record of cycle %0d", owing[i].name(),
                             env.refm.fate(owing[i]), env.cycle));
      if (owing[i].dispatch_cycle == env.cycle - 1)
        env.sb.check(owing[i].joined, $sformatf("model: staged %s did not join beside the kill", owing[i].name()));
    end
    if (shared != null)
      env.sb.check(shared.kill_cycle == NEVER && owes(shared),
                   $sformatf("model: the kill of tag %0d reached retired %s", shared.tag, env.refm.fate(shared)));

    // Ring positions of the instructions that owed reads at the kill
    foreach (owing[i])
      if (owing[i].next_read < owing[i].reads.size() && owing[i].dispatch_cycle < env.cycle - 1)
        positions.push_back(position_of(owing[i]) % JOB_DEPTH);
    young = position_of(victims[$]);
    if (plan.killed == 1 && plan.retired == 0) begin
      hit[0] = same(positions, '{0, 1, 2}) && plan.join_first <= 2;
      hit[1] = same(positions, '{30, 31, 0}) && young == JOB_DEPTH;
      hit[2] = same(positions, '{29, 30, 31}) && plan.join_first == 1;
      hit[3] = same(positions, '{30, 31, 0, 1}) && plan.more > 0;
      if (hit[0]) a_joins[plan.join_first]++;
    end
    if (plan.kind == PLAN_MIXED) begin
      hit[4] = 1'b1;
      e_killed[plan.killed]++;
      e_retired[plan.retired > 0]++;
      e_shared += int'(plan.share_tag);
      e_gaps[plan.join_first]++;
      e_positions[plan.slot][young % JOB_DEPTH] = 1'b1;
    end
    $display("cycle %0d: kill applied, %0d instructions owe reads at ring positions %p, the youngest killed is number %0d",
             env.cycle, positions.size(), positions, young);
  endfunction

  virtual function void final_check(issue_env env);
    super.final_check(env);
    $display("variant a (P, Q, Z at 0, 1, 2): %0d rounds (joining in t: %0d, t + 1: %0d, t + 2: %0d), %0d failed",
             hits[0], a_joins[0], a_joins[1], a_joins[2], fails[0]);
    $display("variant b (30, 31, 0 with Z the 33rd): %0d rounds, %0d failed", hits[1], fails[1]);
    $display("variant c (29, 30, 31, joining in t + 1): %0d rounds, %0d failed", hits[2], fails[2]);
    $display("variant d (30, 31, 0, 1, then more): %0d rounds, %0d failed", hits[3], fails[3]);
    $display("variant e (mixed): %0d rounds, %0d failed; killed 1/2/3/4: %0d/%0d/%0d/%0d, retired ahead none/some: %0d/%0d, sharing the killed tag: %0d, joining t + 1/2/3: %0d/%0d/%0d",
             hits[4], fails[4], e_killed[1], e_killed[2], e_killed[3], e_killed[4], e_retired[0], e_retired[1],
             e_shared, e_gaps[1], e_gaps[2], e_gaps[3]);
    foreach (e_positions[s]) $display("variant e ring positions, lap slot %0d: %b", s, e_positions[s]);
    foreach (a_joins[j]) env.sb.check(a_joins[j] > 0, $sformatf("variant a never joined at offset %0d", j));
    for (int v = 1; v < 4; v++) env.sb.check(hits[v] > 0, $sformatf("variant %s never hit", variant_names[v]));
    for (int k = 1; k <= 4; k++) env.sb.check(e_killed[k] > 0, $sformatf("variant e never killed %0d", k));
    for (int g = 1; g <= 3; g++) env.sb.check(e_gaps[g] > 0, $sformatf("variant e never joined at t + %0d", g));
    env.sb.check(e_retired[0] > 0 && e_retired[1] > 0 && e_shared > 0, "variant e missed a retired case");
    foreach (e_positions[s])
      env.sb.check(e_positions[s] == '1, $sformatf("variant e missed ring positions %b in lap slot %0d",
                                                   ~e_positions[s], s));
  endfunction
endclass
