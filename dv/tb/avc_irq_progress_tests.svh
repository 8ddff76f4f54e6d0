// Interrupts with traps, flushes and back-to-back requests

function automatic string offset_text(int offset);
  if (offset == NEVER) return "none";
  if (offset == 0) return "T";
  return offset > 0 ? $sformatf("T+%0d", offset) : $sformatf("T-%0d", -offset);
endfunction

// Trap and trim latency with the request start, each hold cycle and the accept cycle around the settling report
class avc_irq_trap_latency_test extends avc_irq_base;
  `avc_register_test(avc_irq_trap_latency_test, "irq_trap_latency")

  localparam int TARGET = 4;
  int worst = -1;
  int events;
  int preempted;
  int flushes_killing;
  int worst_by[string];

  function string kind_name(int kind);
    case (kind)
      0: return "trap on a load";
      1: return "trim";
      default: return "trap on a store";
    endcase
  endfunction

  // The settling report and the flush are placed at cycles relative to the rise, NEVER for no flush
  task latency_case(avc_env env, int kind, int settle, int flush, bit written);
    avc_instr access;
    avc_instr user = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_instr victim = avc_instr::arith(FU_MAC, EEW_16, 16);
    logic [MAX_GROUPS-1:0] mask = '0;
    logic [TVAL_W-1:0] tval = {$urandom(), $urandom()};
    logic [CAUSE_W-1:0] cause;
    int fault;
    int low;
    int start;
    int report;
    int latency;
    string what;
    env.wait_idle();
    case (kind)
      0: begin
        access = manual_mem(FU_LOAD, MEM_UNIT, EEW_8, 256);
        fault = urange(70, 250);
      end
      1: begin
        access = manual_mem(FU_LOAD, MEM_FOF, EEW_16, 128);
        fault = urange(70, 127);
      end
      default: begin
        access = manual_mem(FU_STORE, MEM_STRIDED, EEW_8, 200);
        fault = urange(70, 199);
      end
    endcase
    cause = kind == 2 ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
    low = written ? 64 : 0;
    what = $sformatf("%s at %0d%s, settling report in %s, flush %s", kind_name(kind), fault,
                     written ? " with 64 elements written" : "", offset_text(settle), offset_text(flush));
    $display("cycle %0d: %s", env.cycle, what);

    // The flush names the user, so it removes only the unresolved victim behind the branch point
    user.hold_requests = 1'b1;
    victim.hold_requests = 1'b1;
    void'(send(env, access));
    void'(send(env, user));
    void'(send(env, victim));
    env.scalar.branch(victim.stag);
    wait_resolved(env, access);
    env.wait_dispatched(victim);
    env.wait_cycles(2);
    if (written) begin
      env.lsu.inject(access, avc_instr::xlate_range(0, low - 1));
      if (kind == 2) begin
        wait_release(env, access, low, what);
      end else begin
        for (int g = 0; g < MAX_GROUPS; g++)
          if (access.group_mask[g] && min2((g + 1) * elems_per_group(access.eew), access.evl) <= low) mask[g] = 1'b1;
        wait_grants(env, access, mask, what);
      end
    end
    env.lsu.inject(access, avc_instr::xlate_fault(fault, cause, tval));
    env.wait_cycles(3);

    // Rise, settling report and flush by cycle
    start = env.cycle + 2;
    flush_tag = user.stag;
    flush_at = flush == NEVER ? -1 : start + flush;
    while (env.cycle <= start + max2(settle, 0)) begin
      if (env.cycle == start) void'(raise(env));
      if (env.cycle == start + settle) env.lsu.inject(access, avc_instr::xlate_range(low, fault - 1));
      env.wait_cycles(1);
    end
    for (int i = 0; i < 200 && access.event_cycle < 0 && access.irq_cycle < 0 && !access.squashed; i++)
      env.wait_cycles(1);
    env.wait_cycles(6);
    flush_at = -1;
    env.scalar.branch_done();
    env.wait_idle();
    for (int i = 0; i < 200 && env.scalar.irq_level; i++) env.wait_cycles(1);
    expect_true(env, !env.scalar.irq_level, {what, ": the level was never accepted"});
    env.wait_idle();

    // The event within the target, or an accept that took the entry before the event was due
    report = report_cycle(access, 1'b0, low);
    expect_true(env, report == start + settle,
                $sformatf("%s: scenario missed, settling report in %0d, rise in %0d", what, report, start));
    if (flush != NEVER && victim.squashed && victim.kill_cycle == start + flush) flushes_killing++;
    if (access.event_cycle >= 0) begin
      latency = access.event_cycle - report;
      events++;
      worst = max2(worst, latency);
      worst_by[kind_name(kind)] = max2(worst_by.exists(kind_name(kind)) ? worst_by[kind_name(kind)] : -1, latency);
      expect_true(env, latency >= 1 && latency <= TARGET,
                  $sformatf("%s: event %0d cycles after the settling report of cycle %0d, target %0d", what,
                            latency, report, TARGET));
    end else begin
      preempted++;
      expect_true(env, access.irq_cycle >= 0 && access.irq_cycle <= report + TARGET - 1,
                  $sformatf("%s: no event, and the accept of cycle %0d came after the decision was due in %0d",
                            what, access.irq_cycle, report + TARGET - 1));
    end
  endtask

  virtual task run(avc_env env);
    int index;
    for (int settle = -2; settle <= 3; settle++)
      for (int flush = -2; flush <= 4; flush++) begin
        latency_case(env, index % 3, settle, flush < -1 ? NEVER : flush, chance(50));
        index++;
      end
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    foreach (worst_by[kind]) $display("trap latency with interrupts: %s: max %0d cycles", kind, worst_by[kind]);
    $display("figure: trap and trim latency with interrupt requests and flushes around the settling report: max %0d cycles over %0d events, target %0d; %0d rounds taken by an accept first, %0d requests superseded by a decision, %0d flushes that killed",
             worst, events, TARGET, preempted, env.model.irq_cancels, flushes_killing);
    expect_true(env, events >= 12 && flushes_killing >= 10,
                $sformatf("only %0d events and %0d killing flushes", events, flushes_killing));
    expect_true(env, env.model.max_trap_latency <= TARGET,
                $sformatf("reference model saw a trap latency of %0d cycles", env.model.max_trap_latency));
    foreach (env.model.irqs[i]) if (env.model.irqs[i].accept >= 0) accepts_seen++;
    latency_max = env.model.irq_max_latency;
    super.final_check(env);
  endfunction
endclass

// Random traffic with interrupts, faults and flushes, with the worst trap latency
class avc_irq_faults_random_test extends avc_test;
  `avc_register_test(avc_irq_faults_random_test, "irq_faults_random")

  localparam int TARGET = 4;

  virtual function void configure(avc_env env);
    env.knobs.num_instrs = 1500;
    env.knobs.fault_pct = urange(20, 35);
    env.knobs.fault_start_pct = 20;
    env.knobs.fault_lower_late_pct = 20;
    env.knobs.stop_above_pct = 50;
    env.knobs.flush_pct = urange(3, 8);
    env.knobs.flush_taken_pct = 60;
    env.knobs.branch_delay_max = urange(5, 20);
    env.knobs.junk_pct = 30;
    env.knobs.resume_wait_pct = 30;
    env.knobs.disp_gap_pct = min2(int'(env.knobs.disp_gap_pct), 20);
    env.knobs.irq_pct = urange(20, 50);
    env.knobs.irq_gap_min = 2;
    env.knobs.irq_gap_max = urange(10, 40);
    env.knobs.irq_busy_pct = 50;
    env.knobs.irq_busy_min = urange(2, 6);
    env.knobs.irq_linger_max = 2;
    env.knobs.progress_every = 1000;
    $display("interrupts: %0d%% a cycle after a gap of up to %0d; faults %0d%%, branch points %0d%%", env.knobs.irq_pct,
             env.knobs.irq_gap_max, env.knobs.fault_pct, env.knobs.flush_pct);
  endfunction

  virtual function void final_check(avc_env env);
    avc_trap_model m = env.model;
    int accepts = m.irq_case_count[IRQ_STOP] + m.irq_case_count[IRQ_AFTER] + m.irq_case_count[IRQ_HEAD] +
        m.irq_case_count[IRQ_IDLE];
    int take;
    $display("figure: worst trap and trim latency with interrupts %0d cycles over %0d events, target %0d",
             m.max_trap_latency, m.trap_count + m.trim_count, TARGET);
    $display("figure: %0d accepts (stop %0d, after %0d, head %0d, idle %0d), %0d cancelled, longest rise to accept %0d cycles",
             accepts, m.irq_case_count[IRQ_STOP], m.irq_case_count[IRQ_AFTER], m.irq_case_count[IRQ_HEAD],
             m.irq_case_count[IRQ_IDLE], m.irq_cancels, m.irq_max_latency);
    $display("figure: %s", m.irq_take_text(take));
    env.sb.check(m.max_trap_latency <= TARGET,
                 $sformatf("trap latency %0d cycles, target %0d", m.max_trap_latency, TARGET));
    env.sb.check(m.trap_count + m.trim_count >= 50 && accepts >= 50,
                 $sformatf("only %0d traps and trims and %0d accepts", m.trap_count + m.trim_count, accepts));
  endfunction
endclass

// The level raised in every cycle the rules allow, over loads, stores and arithmetic
class avc_irq_back_to_back_test extends avc_test;
  `avc_register_test(avc_irq_back_to_back_test, "irq_back_to_back")

  int last_record;
  int longest_gap;
  int records;
  int last_accept = -NEVER;
  int lowered_at = -NEVER;
  int low_in_accept;

  int record_index;
  int directed_checks;

  virtual function void configure(avc_env env);
    env.knobs.num_instrs = 800;
    env.knobs.random_traffic = 1'b0;
    env.knobs.irq_pct = 0;
    env.knobs.irq_gap_min = 1;
    env.knobs.irq_gap_max = 1;
    env.knobs.irq_busy_pct = 0;
    env.knobs.irq_drop_pct = 0;
    env.knobs.irq_linger_max = 0;
    env.knobs.weight_load = urange(3, 10);
    env.knobs.weight_store = urange(3, 10);
    env.knobs.stall_cycles = 2000;
    env.knobs.progress_every = 2000;
  endfunction

  function void check(avc_env env, bit cond, string msg);
    directed_checks++;
    env.sb.check(cond, msg);
  endfunction

  // Next accept of the model at or after a cycle, within a limit
  task wait_accept(avc_env env, int from, int limit, output avc_irq_rec r);
    r = null;
    for (int i = 0; i < limit && r == null; i++) begin
      env.wait_cycles(1);
      while (record_index < env.model.irqs.size() && r == null) begin
        if (env.model.irqs[record_index].accept >= from) r = env.model.irqs[record_index];
        record_index++;
      end
    end
  endtask

  task wait_resolved(avc_env env, avc_instr instr);
    avc_trap_entry e;
    env.wait_dispatched(instr);
    for (int i = 0; i < 100; i++) begin
      e = env.model.entry_of(int'(instr.tag));
      if (e != null && e.instr == instr && e.resolved_cycle < env.cycle) return;
      env.wait_cycles(1);
    end
    check(env, 1'b0, {"never resolved: ", instr.describe()});
  endtask

  function avc_instr manual_load(int vl);
    avc_instr load = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, vl);
    load.xlate_manual = 1'b1;
    return load;
  endfunction

  function void expect_point(avc_env env, avc_irq_rec r, int rise, int latency, bit after, avc_instr point,
                             string what);
    if (r == null) begin
      check(env, 1'b0, $sformatf("%s: no accept", what));
      return;
    end
    check(env, r.accept - rise == latency && r.seen.after == after && !r.seen.idle && r.seen.stag == point.stag,
          $sformatf("%s: accept %0d cycles after the rise with stag %0d after %b idle %b, expected %0d cycles, stag %0d after %b",
                    what, r.accept - rise, r.seen.stag, r.seen.after, r.seen.idle, latency, point.stag, after));
    $display("figure: %s: accept %0d cycles after the rise, after %b", what, r.accept - rise, r.seen.after);
  endfunction

  // The progress rules one at a time from reset, before the random run
  task progress_early(avc_env env);
    avc_instr head = avc_instr::arith(FU_ALU, EEW_32, 16);
    avc_instr young = avc_instr::arith(FU_MAC, EEW_32, 16);
    avc_instr load;
    avc_instr user;
    avc_trap_entry e;
    avc_irq_rec r;
    int rise;
    int grant;
    string what;
    env.scalar.refetch = 1'b0;
    env.scalar.resume = 1'b0;

    // A retirement after reset lets the first request kill an unwritten head
    env.scalar.push(head);
    env.wait_retired(head);
    env.wait_idle();

    // An entry retired since the last accept, so the request kills an unwritten load at the head
    what = "unwritten load at the head after a retirement";
    $display("cycle %0d: %s", env.cycle, what);
    load = manual_load(8);
    user = avc_instr::arith(FU_ALU, EEW_32, 8);
    env.scalar.push(load);
    env.scalar.push(user);
    env.wait_dispatched(user);
    env.wait_cycles(2);
    rise = env.cycle;
    env.scalar.raise_irq();
    wait_accept(env, rise, 40, r);
    expect_point(env, r, rise, 3, 1'b0, load, what);
    env.wait_idle();

    // Nothing retired since: the request waits for the load's first grant
    what = "unwritten load at the head with nothing retired since the last accept";
    $display("cycle %0d: %s", env.cycle, what);
    load = manual_load(8);
    user = avc_instr::arith(FU_ALU, EEW_32, 8);
    user.hold_requests = 1'b1;
    env.scalar.push(load);
    env.scalar.push(user);
    wait_resolved(env, load);
    env.wait_dispatched(user);
    rise = env.cycle;
    env.scalar.raise_irq();
    env.wait_cycles(12);
    check(env, env.model.irq_live == null && record_index == env.model.irqs.size(),
          $sformatf("%s: a request started before any progress", what));
    env.lsu.inject(load, avc_instr::xlate_range(0, 7));
    wait_accept(env, rise, 60, r);
    e = env.model.entry_of(int'(load.tag));
    grant = e != null && e.instr == load ? e.grant_cycle[0] : NEVER;
    expect_point(env, r, grant + 1, 3, 1'b1, load, {what, ", from the cycle after its grant"});
    user.hold_requests = 1'b0;
    env.wait_idle();

    // The load, the point of an after accept, retired while the level was low: the next request starts at once
    what = "unwritten load at the head after a retirement with the level low";
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_cycles(20);
    load = manual_load(8);
    user = avc_instr::arith(FU_ALU, EEW_32, 8);
    env.scalar.push(load);
    env.scalar.push(user);
    wait_resolved(env, load);
    env.wait_dispatched(user);
    env.wait_cycles(2);
    rise = env.cycle;
    env.scalar.raise_irq();
    wait_accept(env, rise, 40, r);
    expect_point(env, r, rise, 3, 1'b0, load, what);
    env.wait_idle();

    env.scalar.refetch = 1'b1;
    env.scalar.resume = 1'b1;
  endtask

  // A retirement just before the start cycle, then the first request after a reset, after the random run
  task progress_late(avc_env env);
    avc_instr head = avc_instr::arith(FU_ALU, EEW_32, 16);
    avc_instr young = avc_instr::arith(FU_MAC, EEW_32, 16);
    avc_instr load;
    avc_instr user;
    avc_trap_entry e;
    avc_irq_rec r;
    int rise;
    int grant;
    string what;
    env.scalar.refetch = 1'b0;
    env.scalar.resume = 1'b0;

    // A retirement after the last accept of the random run
    env.scalar.push(head);
    env.wait_retired(head);
    env.wait_idle();

    // An entry retired since the last accept, so the request kills an unwritten load at the head
    what = "unwritten load at the head after a retirement";
    $display("cycle %0d: %s", env.cycle, what);
    load = manual_load(8);
    user = avc_instr::arith(FU_ALU, EEW_32, 8);
    env.scalar.push(load);
    env.scalar.push(user);
    env.wait_dispatched(user);
    env.wait_cycles(2);
    rise = env.cycle;
    env.scalar.raise_irq();
    wait_accept(env, rise, 40, r);
    expect_point(env, r, rise, 3, 1'b0, load, what);
    env.wait_idle();

    // Nothing retired since that head accept. A head load with no groups retires while the level is high,
    // and the request starts in the cycle after its retire cycle, which is its record cycle.
    what = "level high before the retirement of a load with no groups";
    $display("cycle %0d: %s", env.cycle, what);
    load = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, 0);
    user = manual_load(8);
    env.scalar.push(load);
    env.scalar.push(user);
    env.wait_dispatched(user);
    rise = env.cycle;
    env.scalar.raise_irq();
    env.wait_retired(load);
    wait_accept(env, rise, 40, r);
    expect_point(env, r, load.ret_cycle, 3, 1'b0, user, {what, ", from the cycle after its retire cycle"});
    env.wait_idle();

    // Reset, which counts as a retirement
    env.assert_reset(3);
    env.wait_cycles(1);
    while (env.reset_left > 0) env.wait_cycles(1);

    // Nothing is written and reset counts as a retirement: the request kills the resolved arithmetic head
    what = "first request after reset, resolved arithmetic head, nothing written";
    $display("cycle %0d: %s", env.cycle, what);
    head = avc_instr::arith(FU_ALU, EEW_32, 16);
    head.hold_requests = 1'b1;
    young.hold_requests = 1'b1;
    env.scalar.push(head);
    env.scalar.push(young);
    wait_resolved(env, head);
    env.wait_dispatched(young);
    env.wait_cycles(2);
    rise = env.cycle;
    env.scalar.raise_irq();
    wait_accept(env, rise, 40, r);
    expect_point(env, r, rise, 3, 1'b0, head, what);
    head.hold_requests = 1'b0;
    young.hold_requests = 1'b0;
    env.wait_idle();

    env.scalar.refetch = 1'b1;
    env.scalar.resume = 1'b1;
  endtask

  virtual task run(avc_env env);
    env.wait_reset_done();
    progress_early(env);
    env.knobs.irq_pct = 100;
    env.knobs.random_traffic = 1'b1;
    env.wait_idle();

    // Give the level up, let a request under way end, then the remaining directed cases
    env.knobs.irq_pct = 0;
    env.scalar.lower_irq();
    env.wait_cycles(8);
    env.wait_idle();
    progress_late(env);
    env.wait_idle();
  endtask

  // The one low cycle falls in the accept cycle itself when the start is known, else in the cycle after
  // it; the scalar model raises the level again in the next cycle
  virtual function void drive(avc_env env, ref avc_in_t in);
    avc_irq_rec live = env.model.irq_live;
    if (live != null && live.start + 3 == env.cycle && chance(50)) begin
      in.irq_pending = 1'b0;
      lowered_at = env.cycle;
    end else if (env.cycle == last_accept + 1 && lowered_at != last_accept) begin
      in.irq_pending = 1'b0;
    end
  endfunction

  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    if (in.rst_n !== 1'b1) return;
    if (out.irq_accept_valid === 1'b1) begin
      last_accept = env.cycle;
      if (lowered_at == env.cycle) low_in_accept++;
    end
    if (out.ret_valid === 1'b1) begin
      records++;
      longest_gap = max2(longest_gap, env.cycle - last_record);
      last_record = env.cycle;
    end
  endfunction

  virtual function void final_check(avc_env env);
    avc_trap_model m = env.model;
    int accepts = m.irq_case_count[IRQ_STOP] + m.irq_case_count[IRQ_AFTER] + m.irq_case_count[IRQ_HEAD] +
        m.irq_case_count[IRQ_IDLE];
    int take;
    $display("figure: %0d accepts (stop %0d, after %0d, head %0d, idle %0d) for %0d retire records and %0d squashed entries, longest stretch without a record %0d cycles",
             accepts, m.irq_case_count[IRQ_STOP], m.irq_case_count[IRQ_AFTER], m.irq_case_count[IRQ_HEAD],
             m.irq_case_count[IRQ_IDLE], records, env.sb.squashed, longest_gap);
    $display("figure: longest rise to accept %0d cycles, %0d accepts with the level low in the accept cycle; %s",
             m.irq_max_latency, low_in_accept, m.irq_take_text(take));
    env.sb.check(env.scalar.generated == env.knobs.num_instrs,
                 $sformatf("%0d of %0d instructions generated", env.scalar.generated, env.knobs.num_instrs));
    env.sb.check(accepts >= 200 && directed_checks >= 6, $sformatf("only %0d accepts and %0d directed checks", accepts,
                                                                    directed_checks));
  endfunction
endclass

// Flushes every cycle, every second and every third cycle while a request is under way
class avc_irq_flush_storm_test extends avc_irq_base;
  `avc_register_test(avc_irq_flush_storm_test, "irq_flush_storm")

  // Every case meets the progress condition at the rise, so the accept comes exactly 3 cycles after it
  localparam int BOUND = 3;
  int period;
  int next_flush = NEVER;
  avc_instr pool[$];
  avc_instr anchor;
  int worst = -1;
  int storm_kills;
  int storm_flushes;

  // Flush off the youngest pool entry still in flight, or name the anchor once none is left
  virtual function void drive(avc_env env, ref avc_in_t in);
    scalar_tag_t tag;
    if (next_flush == NEVER || env.cycle < next_flush || in.flush_valid === 1'b1) return;
    next_flush = env.cycle + period;
    tag = anchor.stag;
    for (int i = pool.size() - 1; i >= 0; i--)
      if (pool[i].dispatched && !pool[i].squashed && !pool[i].retired) begin
        tag = stag_add(pool[i].stag, -1);
        break;
      end
    in.flush_valid = 1'b1;
    in.flush_stag = tag;
    env.scalar.flush_sent_cycle = env.cycle;
    env.scalar.flush_sent_tag = tag;
    env.scalar.flushes++;
    storm_flushes++;
  endfunction

  // The storm ends with the accept, so no flush reaches the next case
  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    super.observe(env, in, out);
    if (out.irq_accept_valid === 1'b1) next_flush = NEVER;
  endfunction

  task storm_case(avc_env env, int every, int first, bit written);
    avc_instr writer = avc_instr::arith(FU_MAC, EEW_32, 8);
    avc_irq_rec r;
    int rise;
    int killed;
    string what = $sformatf("flush every %0d cycles from %s, %s", every, offset_text(first),
                            written ? "a written entry at the head" : "nothing written");
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    pool.delete();
    for (int i = 0; i < NUM_ENTRIES - 2; i++) begin
      avc_instr instr = avc_instr::arith(i % 2 ? FU_ALU : FU_PERM, EEW_32, 8 * urange(1, 4));
      instr.hold_requests = 1'b1;
      pool.push_back(instr);
    end
    writer.cpl_wait = 80;
    if (written) void'(send(env, writer));
    foreach (pool[i]) void'(send(env, pool[i]));
    env.scalar.branch(pool[0].stag);
    if (written) wait_grants(env, writer, 8'b1, what);
    env.wait_dispatched(pool[pool.size() - 1]);
    env.wait_cycles(2);

    // The storm starts around the rise and ends at the accept
    anchor = written ? writer : pool[0];
    period = every;
    rise = env.cycle + 2;
    next_flush = rise + first;
    while (env.cycle < rise) env.wait_cycles(1);
    void'(raise(env));
    wait_accept(env, what, 200, r);
    next_flush = NEVER;
    env.wait_cycles(2);
    env.scalar.branch_done();
    env.wait_idle();
    if (r == null) return;
    foreach (pool[i]) if (pool[i].squashed && pool[i].kill_cycle < r.accept) killed++;
    storm_kills += killed;
    worst = max2(worst, r.accept - rise);
    figures.push_back($sformatf("%s: %s accept %0d cycles after the rise, %0d entries flushed before it", what,
                                r.point_case.name(), r.accept - rise, killed));
    expect_true(env, r.accept - rise == BOUND && r.start == rise,
                $sformatf("%s: request started %0d and accepted %0d cycles after the rise, expected %0d (%s)", what,
                          r.start - rise, r.accept - rise, BOUND, r.describe()));
    if (written) expect_survived(env, writer, what);
  endtask

  // One flush in T, T + 1 or T + 2 removes every unresolved entry behind the written one, with one
  // more instruction dispatched in the start cycle
  task single_case(avc_env env, int offset);
    avc_instr writer = avc_instr::arith(FU_MAC, EEW_32, 8);
    avc_instr late = avc_instr::arith(FU_ALU, EEW_32, 8);
    avc_irq_rec r;
    int rise;
    int killed;
    string what = $sformatf("one flush in %s behind a written entry, with a dispatch in the start cycle", offset_text(offset));
    $display("cycle %0d: %s", env.cycle, what);
    env.wait_idle();
    pool.delete();
    for (int i = 0; i < 10; i++) begin
      avc_instr instr = avc_instr::arith(i % 2 ? FU_ALU : FU_PERM, EEW_32, 8 * urange(1, 4));
      instr.hold_requests = 1'b1;
      pool.push_back(instr);
    end
    writer.cpl_wait = 80;
    void'(send(env, writer));
    foreach (pool[i]) void'(send(env, pool[i]));
    env.scalar.branch(pool[0].stag);
    wait_grants(env, writer, 8'b1, what);
    env.wait_dispatched(pool[pool.size() - 1]);
    env.wait_cycles(2);
    rise = env.cycle;
    void'(raise(env));
    void'(send(env, late));
    flush_tag = writer.stag;
    if (offset == 0) env.scalar.flush(flush_tag);
    else flush_at = rise + offset;
    wait_accept(env, what, 60, r);
    flush_at = -1;
    env.wait_cycles(2);
    env.scalar.branch_done();
    env.wait_idle();
    if (r == null) return;
    foreach (pool[i]) if (pool[i].squashed && pool[i].kill_cycle == rise + offset) killed++;
    storm_kills += killed;
    worst = max2(worst, r.accept - rise);
    figures.push_back($sformatf("%s: %s accept %0d cycles after the rise, %0d entries flushed", what,
                                r.point_case.name(), r.accept - rise, killed));
    expect_true(env, killed == pool.size(), $sformatf("%s: scenario missed, %0d entries flushed", what, killed));
    expect_true(env, r.accept - rise == BOUND && r.start == rise,
                $sformatf("%s: request started %0d and accepted %0d cycles after the rise, expected %0d (%s)", what,
                          r.start - rise, r.accept - rise, BOUND, r.describe()));
    expect_survived(env, writer, what);
  endtask

  virtual task run(avc_env env);
    for (int offset = 0; offset <= 2; offset++) single_case(env, offset);
    for (int every = 1; every <= 3; every++)
      for (int first = -2; first <= 2; first++) begin
        storm_case(env, every, first, 1'b1);
        storm_case(env, every, first, 1'b0);
      end
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    figures.push_back($sformatf("flush storms: longest rise to accept %0d cycles, bound %0d, %0d flushes, %0d entries flushed ahead of an accept",
                                worst, BOUND, storm_flushes, storm_kills));
    expect_true(env, storm_kills >= 30, $sformatf("scenario missed, only %0d entries flushed during requests", storm_kills));
    latency_max = worst;
    super.final_check(env);
  endfunction
endclass

// A store that traps while it owes a granted group moves into the reserved slot as the next instruction,
// dispatched in the event cycle or one cycle later, takes the head, and the next accept kills that head
class avc_irq_reserved_head_test extends avc_irq_base;
  `avc_register_test(avc_irq_reserved_head_test, "irq_reserved_head")

  // Cycles of each input, counted from the first cycle after reset
  localparam int MAC_AT = 3;
  localparam int RISE_AT = 8;
  localparam int STORE_AT = 12;
  localparam int STORE_DISP_AT = 16;
  localparam int RESOLVE_AT = 17;
  localparam int HINT_AT = 20;
  localparam int FAULT_AT = 24;
  localparam int GROUP1_AFTER = 50;
  localparam int GROUP1_WAIT = 40;
  localparam logic [TVAL_W-1:0] FAULT_TVAL = 64'h0000_0040_0000_0010;

  bit late_only;
  int latency = -1;
  int hint_cycle = -1;
  wake_t hint;
  int rounds;

  virtual function void configure(avc_env env);
    super.configure(env);
    env.scalar.resolve_auto = 1'b0;
    env.knobs.wake_lead = -1;
    env.knobs.ce_delay_max = 0;
    env.knobs.fu_cpl_delay_max = 0;
  endfunction

  // Hint the ALU clock once, because the scalar model sends no hints here
  virtual function void drive(avc_env env, ref avc_in_t in);
    if (env.cycle != hint_cycle) return;
    in.wake_valid = 1'b1;
    in.wake = hint;
  endfunction

  // Wait for a cycle of the round, which the stimulus must not have missed
  task wait_until(avc_env env, int cycle, string what);
    expect_true(env, env.cycle <= cycle,
                $sformatf("%s: testbench late for cycle %0d, now in %0d", what, cycle, env.cycle));
    while (env.cycle < cycle) env.wait_cycles(1);
  endtask

  // Run one round from reset, with the ALU dispatched alu_after cycles after the store's event
  task round(avc_env env, int alu_after);
    avc_instr mac = avc_instr::arith(FU_MAC, EEW_8, 4);
    avc_instr store = avc_instr::mem(FU_STORE, MEM_UNIT, EEW_64, 8);
    avc_instr alu = avc_instr::arith(FU_ALU, EEW_8, 4);
    avc_dir_record record;
    avc_trap_entry entry;
    avc_irq_rec first;
    avc_irq_rec second;
    int base;
    int first_rise;
    int second_rise;
    int report;
    int event_at;
    string what = alu_after == 0 ? "ALU dispatched in the store's event cycle" :
        $sformatf("ALU dispatched %0d cycle after the store's event", alu_after);

    // Start from reset with every clock request low
    env.wait_idle();
    env.wait_cycles(40);
    env.assert_reset(3);
    env.wait_cycles(1);
    while (env.reset_left > 0) env.wait_cycles(1);
    base = env.cycle;
    $display("cycle %0d: %s, first cycle after reset", env.cycle, what);

    mac.hold_requests = 1'b1;
    store.xlate_manual = 1'b1;
    store.req_order = '{1, 0};
    store.cpl_wait = GROUP1_WAIT;
    alu.hold_requests = 1'b1;
    hint.op_class = FU_ALU;
    hint.lanes = avc_power_model::lanes_of(alu.payload());
    hint_cycle = base + HINT_AT;

    // Kill the unwritten MAC at the head with the first accept
    wait_until(env, base + MAC_AT, what);
    void'(send(env, mac));
    wait_until(env, base + RISE_AT, what);
    first_rise = raise(env);

    // Present the store in the drain window, so that its clocks run when the window ends
    wait_until(env, base + STORE_AT, what);
    record = send(env, store);
    wait_accept(env, what, 20, first);

    // Resolve the store and clear elements 0 and 1 as group 1 is granted, which the FU then holds
    wait_until(env, base + RESOLVE_AT, what);
    $display("cycle %0d: %s, horizon and clear of elements 0 and 1", env.cycle, what);
    env.scalar.resolve_to(store.stag);
    env.lsu.inject(store, avc_instr::xlate_range(0, 1));

    // Complete group 0 in the cycle after its grant
    wait_until(env, base + RESOLVE_AT + 1, what);
    store.cpl_wait = 0;

    // Report the fault at element 2
    wait_until(env, base + FAULT_AT, what);
    $display("cycle %0d: %s, fault report at element 2", env.cycle, what);
    env.lsu.inject(store, avc_instr::xlate_fault(2, CAUSE_STORE_ACCESS, FAULT_TVAL));
    report = env.cycle;

    // Take the event cycle from the earlier round, because the dispatch is driven before the event can be seen
    if (alu_after == 0) begin
      event_at = report + latency;
      wait_until(env, event_at, what);
    end else begin
      for (int i = 0; i < 10 && store.event_cycle < 0; i++) env.wait_cycles(1);
      event_at = store.event_cycle;
      latency = event_at - report;
      wait_until(env, event_at + alu_after, what);
    end
    $display("cycle %0d: %s, ALU presented", env.cycle, what);
    void'(send(env, alu));

    // Raise the level again while the store holds the reserved slot
    wait_until(env, event_at + 2, what);
    entry = env.model.entry_of(int'(store.tag));
    if (entry != null && entry.instr != store) entry = null;
    second_rise = raise(env);
    $display("cycle %0d: %s, level raised behind the reserved store", env.cycle, what);
    wait_accept(env, what, 200, second);
    env.wait_idle();
    rounds++;

    figures.push_back($sformatf({"%s: from the first cycle after reset, MAC dispatched in %0d, head accept in %0d, ",
                                 "store dispatched in %0d with tag %0d, group 1 granted in %0d, group 0 granted in %0d ",
                                 "and completed in %0d, released to 2 in %0d, fault report in %0d, event in %0d, ALU ",
                                 "dispatched in %0d with tag %0d, group 1 completed in %0d, store record in %0d, ",
                                 "second accept in %0d"},
                                what, mac.disp_cycle - base, first != null ? first.accept - base : -1,
                                store.disp_cycle - base, store.tag, record.grant[1] - base, record.grant[0] - base,
                                record.cpl[0] - base, release_cycle(store, 2) - base, report - base,
                                store.event_cycle - base, alu.disp_cycle - base, alu.tag, record.cpl[1] - base,
                                store.ret_cycle - base, second != null ? second.accept - base : -1));

    // Check the first accept, whose point is the unwritten MAC
    expect_accept(env, first, IRQ_HEAD, mac, 0, first_rise, 3, {what, ", first accept"});
    expect_squashed(env, mac, first != null ? first.accept : -1, what);

    // Check that the store wrote after that accept and still owes group 1 when the ALU takes the head
    expect_true(env, store.disp_cycle == base + STORE_DISP_AT && record.grant[1] == base + RESOLVE_AT &&
                record.grant[0] == base + RESOLVE_AT + 1 && record.cpl[0] == base + RESOLVE_AT + 2 &&
                record.cpl[1] > base + GROUP1_AFTER,
                $sformatf("%s: scenario missed, store dispatched in %0d, groups 1 and 0 granted in %0d and %0d, completed in %0d and %0d, first cycle after reset %0d",
                          what, store.disp_cycle, record.grant[1], record.grant[0], record.cpl[1], record.cpl[0], base));
    expect_true(env, release_cycle(store, 2) < store.event_cycle && max_release(store) == 2,
                $sformatf("%s: scenario missed, store released to 2 in %0d, highest limit %0d, event in %0d", what,
                          release_cycle(store, 2), max_release(store), store.event_cycle));
    expect_true(env, store.event_cycle >= 0 && alu.dispatched && alu.disp_cycle == store.event_cycle + alu_after,
                $sformatf("%s: scenario missed, ALU dispatched in %0d, store event in %0d", what, alu.disp_cycle,
                          store.event_cycle));
    expect_true(env, entry != null && entry.reserved_cycle == store.event_cycle + 1 &&
                record.cpl[1] > alu.disp_cycle,
                $sformatf("%s: scenario missed, store in the reserved slot from %s, group 1 completed in %0d, ALU dispatched in %0d",
                          what, entry == null ? "never" : $sformatf("%0d", entry.reserved_cycle), record.cpl[1],
                          alu.disp_cycle));

    // Check the trap, the record after the owed group and the accept that kills the new head
    expect_event(env, store, ANS_TRAP, 2, 8, CAUSE_STORE_ACCESS, FAULT_TVAL, what);
    void'(expect_latency(env, store, report, what));
    expect_record(env, store, RET_TRAPPED, 2, 8, what);
    expect_true(env, store.ret_cycle > record.cpl[1],
                $sformatf("%s: store record in %0d, group 1 completed in %0d", what, store.ret_cycle, record.cpl[1]));
    expect_accept(env, second, IRQ_HEAD, alu, 0, second_rise, store.ret_cycle + 3 - second_rise,
                  {what, ", second accept"});
    expect_squashed(env, alu, second != null ? second.accept : -1, what);
    expect_true(env, grant_total(alu) == 0, $sformatf("%s: ALU granted", what));
    expect_no_errors(env, what);
  endtask

  virtual task run(avc_env env);
    env.wait_reset_done();
    round(env, 1);
    if (!late_only) round(env, 0);
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    expect_true(env, rounds == (late_only ? 1 : 2), $sformatf("%0d rounds ran", rounds));
    super.final_check(env);
  endfunction
endclass

// The round with the ALU dispatched one cycle after the event, alone
class avc_irq_reserved_head_late_test extends avc_irq_reserved_head_test;
  `avc_register_test(avc_irq_reserved_head_late_test, "irq_reserved_head_late")
  function new();
    late_only = 1'b1;
  endfunction
endclass
