// Commit stall, settled query and retirement tests

// Causes of a commit stall, and the waits left out
typedef enum int {
  STALL_UNRESOLVED,
  STALL_RESOLVE_LATENCY,
  STALL_RESERVED,
  STALL_OLDER_MEMORY,
  STALL_CLEAR_LATENCY,
  STALL_FRONTIER,
  STALL_OTHER,
  STALL_FULL_FINISHED,
  STALL_FULL_UNRESOLVED,
  STALL_FULL_WORKING,
  STALL_CAUSES
} avc_stall_cause_e;

// Commit-caused stalls over a load-heavy mix with prompt translation and resolution.
//
// An FU is busy in a cycle when it has a request up, a group issued into its pipeline and not yet
// granted, or a granted group whose completion is still to come. A group that waits for the group
// of its chained producer has not issued, so it does not make the FU busy.
//
// A commit stall is an FU cycle with a request up and no grant, or a cycle in which a dispatch is
// refused because the table is full and its head has completed every group in an earlier cycle
// but has not retired. Until the scalar core has presented a horizon that covers the entry (the
// requesting entry, or the finished head) the wait is the scalar core's and is left out. From the
// cycle in which such a horizon is presented, every wait counts, whatever holds the grant: the
// registered resolution, an older memory entry that is still translating or has just cleared, the
// load frontier or the reserved slot.
class avc_commit_stall_test extends avc_test;
  `avc_register_test(avc_commit_stall_test, "commit_stall")

  // Pipeline latency of each FU from issue to its write request, in cycles
  int latency[NUM_FUS];
  int resolve_max = 3;
  int xlate_window = 3;
  int total = 20000;
  real target_pct = 2.0;

  // Program built so far, and consumers whose producer is named at dispatch
  int generated;
  avc_instr undispatched[$];
  avc_instr consumers[$];
  avc_instr producers[$];
  avc_instr tag_owner[NUM_ENTRIES];

  // Horizon as presented on the pins, this cycle included
  bit horizon_valid;
  scalar_tag_t horizon;

  // Figures
  int busy[NUM_FUS];
  int narrow_busy[NUM_FUS];
  int stalls[NUM_FUS][STALL_CAUSES];
  int dispatch_lost[STALL_CAUSES];
  int xlate_worst;
  int xlate_late;
  longint load_sum;
  longint entry_sum;
  int load_peak;
  int samples;

  virtual function void configure(avc_env env);
    latency = '{20, urange(1, 2), urange(4, 6), urange(1, 3), urange(3, 5)};
    env.knobs.random_traffic = 1'b0;
    env.knobs.disp_gap_pct = 0;
    env.knobs.stag_gap_max = 1;
    env.knobs.resolve_pct = 100;
    env.knobs.resolve_delay_max = 0;
    env.knobs.query_pct = 0;
    env.knobs.chain_pct = 0;
    env.knobs.fu_wait_max = 0;
    env.knobs.fu_cpl_delay_max = 1;
    env.knobs.fu_withdraw_pct = 0;
    env.knobs.fu_hold_max = 1000000;
    env.knobs.fu_oldest_pct = 100;
    env.knobs.fu_age_order = 1'b1;
    env.knobs.lsu_fast = 1'b1;
    env.knobs.lsu_port_pct = 100;
    env.knobs.max_cycles = 200000;
    env.knobs.progress_every = 2000;
    $display("commit stall mix: %0d instructions, FU latencies %0d/%0d/%0d/%0d/%0d, resolution within %0d cycles, translation within %0d",
             total, latency[0], latency[1], latency[2], latency[3], latency[4], resolve_max, xlate_window);
  endfunction

  // Pick vl for a register group of 2 ** lmul at this EEW, with a short strip now and then
  function int pick_vl(eew_e eew, int lmul);
    int vlmax = elems_per_group(eew) << lmul;
    if (chance(10)) return urange(1, vlmax - 1);
    return vlmax;
  endfunction

  function int pick_lmul();
    int roll = urange(0, 99);
    if (roll < 10) return 0;
    if (roll < 20) return 2;
    return 1;
  endfunction

  // Ascending request order and a translation plan that ends within the window
  function void prepare(avc_instr instr);
    instr.req_order.delete();
    for (int k = 0; k < MAX_GROUPS; k++) if (instr.group_mask[k]) instr.req_order.push_back(k);
    if (instr.is_memory() && instr.vstart < instr.evl) plan_xlate(instr);
  endfunction

  // One range, or two when a page boundary splits it, in either order
  function void plan_xlate(avc_instr instr);
    avc_xlate_step first;
    avc_xlate_step second;
    int lo = instr.vstart;
    int hi = instr.evl - 1;
    int mid;
    if (hi == lo || chance(60)) begin
      instr.xlate_steps.push_back(avc_instr::xlate_range(lo, hi, urange(0, 1)));
      return;
    end
    mid = urange(lo, hi - 1);
    first = avc_instr::xlate_range(lo, mid, urange(0, 1));
    second = avc_instr::xlate_range(mid + 1, hi, 0);
    if (chance(30)) begin
      first = avc_instr::xlate_range(mid + 1, hi, urange(0, 1));
      second = avc_instr::xlate_range(lo, mid, 0);
    end
    second.same_cycle = chance(50);
    instr.xlate_steps.push_back(first);
    instr.xlate_steps.push_back(second);
  endfunction

  function avc_instr load(eew_e eew, int vl, mem_mode_e mode = MEM_UNIT);
    avc_instr instr = avc_instr::mem(FU_LOAD, mode, eew, vl);
    prepare(instr);
    return instr;
  endfunction

  function avc_instr store(eew_e eew, int vl);
    avc_instr instr = avc_instr::mem(FU_STORE, chance(80) ? MEM_UNIT : MEM_STRIDED, eew, vl);
    prepare(instr);
    return instr;
  endfunction

  function avc_instr arith(op_class_e cls, eew_e eew, int vl, bit fp, bit sat,
                           group_mode_e mode = GRP_RANGE);
    avc_instr instr = avc_instr::arith(cls, eew, vl, 0, mode);
    instr.flag_fp = fp;
    instr.flag_sat = sat;
    instr.no_stop = mode == GRP_SINGLE && cls == FU_PERM;
    prepare(instr);
    return instr;
  endfunction

  // Append in program order; the producer's VCU tag is named when the consumer dispatches
  function void emit(avc_env env, avc_instr instr, avc_instr producer = null);
    env.scalar.push(instr);
    instr.resolve_time = NEVER;
    undispatched.push_back(instr);
    if (producer != null) begin
      consumers.push_back(instr);
      producers.push_back(producer);
    end
    generated++;
  endfunction

  // One strip of a kernel: loads at LMUL 2 and the arithmetic and stores that use them
  function void push_strip(avc_env env);
    int kind = urange(0, 99);
    int lmul = pick_lmul();
    eew_e eew = chance(70) ? EEW_32 : EEW_16;
    int vl = pick_vl(eew, lmul);
    avc_instr x;
    avc_instr y;
    avc_instr z;
    avc_instr a;
    avc_instr b;
    if (kind < 30) begin
      // dot product, reduced now and then
      x = load(eew, vl);
      y = load(eew, vl, chance(30) ? MEM_STRIDED : MEM_UNIT);
      a = arith(FU_MAC, eew, vl, 1'b1, 1'b0);
      emit(env, x);
      emit(env, y);
      emit(env, a, y);
      if (chance(20)) emit(env, arith(FU_PERM, eew, vl, 1'b1, 1'b0, GRP_SINGLE), a);
    end else if (kind < 60) begin
      // three rows of a matrix against one vector
      x = load(eew, vl, MEM_STRIDED);
      y = load(eew, vl, MEM_STRIDED);
      z = load(eew, vl, MEM_STRIDED);
      a = arith(FU_MAC, eew, vl, 1'b1, 1'b0);
      emit(env, x);
      emit(env, y);
      emit(env, z);
      emit(env, a, z);
    end else if (kind < 80) begin
      // axpy
      x = load(eew, vl);
      y = load(eew, vl);
      a = arith(FU_MAC, eew, vl, 1'b1, 1'b0);
      emit(env, x);
      emit(env, y);
      emit(env, a, y);
      emit(env, store(eew, vl), a);
    end else if (kind < 88) begin
      // saturating audio gain
      eew = EEW_16;
      vl = pick_vl(eew, lmul);
      x = load(eew, vl);
      a = arith(FU_ALU, eew, vl, 1'b0, 1'b1);
      emit(env, x);
      emit(env, a, x);
      emit(env, store(eew, vl), a);
    end else if (kind < 93) begin
      // gather through an index vector, then a slide
      a = arith(FU_ALU, eew, vl, 1'b0, 1'b0);
      x = load(eew, vl, MEM_INDEXED);
      b = arith(FU_PERM, eew, vl, 1'b0, 1'b0);
      emit(env, a);
      emit(env, x, a);
      emit(env, b, x);
    end else begin
      // two-tap filter
      x = load(eew, vl);
      y = load(eew, vl, MEM_STRIDED);
      a = arith(FU_MAC, eew, vl, 1'b1, 1'b0);
      b = arith(FU_MAC, eew, vl, 1'b1, 1'b0);
      emit(env, x);
      emit(env, y);
      emit(env, a, x);
      emit(env, b, y);
      emit(env, store(eew, vl), b);
    end
  endfunction

  virtual task run(avc_env env);
    while (generated < total) begin
      while (env.scalar.stream.size() < 4 && generated < total) push_strip(env);
      env.wait_cycles(1);
    end
    env.wait_idle();
  endtask

  // Name the producer at dispatch while it is still in flight
  virtual function void drive(avc_env env, ref avc_in_t in);
    avc_instr current = env.scalar.current;
    avc_instr producer;
    if (current == null || consumers.size() == 0 || consumers[0] != current) return;
    producer = producers[0];
    current.chain_valid = producer.dispatched && !producer.retired && tag_owner[producer.tag] == producer;
    current.chain_tag = producer.tag;
    in.disp = current.payload();
  endfunction

  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    if (in.rst_n !== 1'b1) return;
    if (in.resolve_valid === 1'b1) begin
      horizon_valid = 1'b1;
      horizon = in.resolve_stag;
    end
    take_dispatch(env);
    issue(env, out);
    measure(env, in, out);
    check_xlate(env, in);
    if (env.cycle % 2000 == 0 && env.cycle > 0)
      $display("cycle %0d: %s", env.cycle, figure_text());
  endfunction

  // A dispatched instruction gets its resolution time, and its groups wait to issue
  function void take_dispatch(avc_env env);
    while (undispatched.size() > 0 && undispatched[0].dispatched) begin
      avc_instr instr = undispatched.pop_front();
      avc_fu_model unit = env.fu[int'(instr.op_class)];
      instr.resolve_time = env.cycle + urange(1, resolve_max);
      tag_owner[instr.tag] = instr;
      foreach (unit.waiting[i]) if (unit.waiting[i].instr == instr) unit.waiting[i].ready_cycle = NEVER;
    end
    while (consumers.size() > 0 && consumers[0].dispatched) begin
      void'(consumers.pop_front());
      void'(producers.pop_front());
    end
  endfunction

  // Operands of a group: the producer's group on the chaining outputs, a reduction needs them all
  function bit operands_ready(avc_env env, avc_fu_job job, avc_out_t out);
    logic [MAX_GROUPS-1:0] need;
    if (!job.instr.chain_valid) return 1'b1;
    if (env.cycle <= job.instr.disp_cycle) return 1'b0;
    need = job.instr.group_mode == GRP_SINGLE ? '1 : MAX_GROUPS'(1) << min2(job.group, MAX_GROUPS - 1);
    return (out.chain_groups[job.tag] & need) == need;
  endfunction

  // Issue one group a cycle per FU, in age order
  function void issue(avc_env env, avc_out_t out);
    for (int fu = 0; fu < NUM_FUS; fu++) begin
      avc_fu_model unit = env.fu[fu];
      int oldest = -1;
      foreach (unit.waiting[i])
        if (unit.waiting[i].ready_cycle == NEVER &&
            (oldest < 0 || unit.older_job(unit.waiting[i], unit.waiting[oldest])))
          oldest = i;
      if (oldest >= 0 && operands_ready(env, unit.waiting[oldest], out))
        unit.waiting[oldest].ready_cycle = env.cycle + latency[fu];
    end
  endfunction

  function bit covered(avc_trap_entry e);
    return horizon_valid && stag_covered(e.disp.stag, horizon);
  endfunction

  // Why a request of this cycle waits; the model holds the state at the start of the cycle
  function avc_stall_cause_e classify(avc_env env, int fu, write_req_t req);
    avc_trap_entry e = env.model.entry_of(int'(req.tag));
    int index;
    int latest = -NEVER;
    bit translating = 1'b0;
    if (e == null) return STALL_OTHER;
    if (!covered(e)) return STALL_UNRESOLVED;
    if (env.model.reserved_valid && env.model.reserved_tag != e.tag) return STALL_RESERVED;
    if (fu == int'(FU_STORE)) return STALL_OTHER;
    index = env.model.index_of(e);
    for (int i = 0; i < index; i++)
      if (env.model.table_q[i].is_mem) begin
        if (env.model.table_q[i].cleared_cycle == NEVER) translating = 1'b1;
        else latest = max2(latest, env.model.table_q[i].cleared_cycle);
      end
    if (translating) return STALL_OLDER_MEMORY;
    if (fu == int'(FU_LOAD) && e.frontier_cycle[int'(req.group)] == NEVER) return STALL_FRONTIER;
    if (e.resolved_cycle > env.cycle) return STALL_RESOLVE_LATENCY;
    if (latest >= env.cycle - 2) return STALL_CLEAR_LATENCY;
    return STALL_OTHER;
  endfunction

  // Busy and stalled FU cycles, and dispatches refused by a full table
  function void measure(avc_env env, avc_in_t in, avc_out_t out);
    for (int fu = 0; fu < NUM_FUS; fu++) begin
      avc_fu_model unit = env.fu[fu];
      bit active = unit.request_on || unit.writing.size() > 0 || in.cpl_valid[fu] === 1'b1;
      foreach (unit.waiting[i]) if (unit.waiting[i].ready_cycle != NEVER) active = 1'b1;
      if (unit.request_on || unit.writing.size() > 0 || in.cpl_valid[fu] === 1'b1) narrow_busy[fu]++;
      if (active) busy[fu]++;
      if (in.wr_req_valid[fu] === 1'b1 && out.wr_grant[fu] !== 1'b1) begin
        avc_stall_cause_e cause = classify(env, fu, in.wr_req[fu]);
        stalls[fu][cause]++;
      end
    end

    if (in.disp_valid === 1'b1 && out.disp_ready !== 1'b1 && env.model.size() == NUM_ENTRIES) begin
      avc_trap_entry head = env.model.at(0);
      if (!head.finished()) dispatch_lost[STALL_FULL_WORKING]++;
      else if (!covered(head)) dispatch_lost[STALL_FULL_UNRESOLVED]++;
      else dispatch_lost[STALL_FULL_FINISHED]++;
    end

    load_peak = max2(load_peak, loads_in_flight(env));
    load_sum += loads_in_flight(env);
    entry_sum += env.model.size();
    samples++;
  endfunction

  function int loads_in_flight(avc_env env);
    int count;
    foreach (env.model.table_q[i]) if (env.model.table_q[i].is_load) count++;
    return count;
  endfunction

  // Every translation report within the window after its entry's dispatch
  function void check_xlate(avc_env env, avc_in_t in);
    for (int p = 0; p < XLATE_PORTS; p++) begin
      avc_trap_entry e;
      int delay;
      if (in.xlate_valid[p] !== 1'b1) continue;
      e = env.model.entry_of(int'(in.xlate[p].tag));
      if (e == null) continue;
      delay = env.cycle - e.disp_cycle;
      xlate_worst = max2(xlate_worst, delay);
      if (delay > xlate_window) xlate_late++;
    end
  endfunction

  function bit counts_as_commit(avc_stall_cause_e cause);
    return !(cause inside {STALL_UNRESOLVED, STALL_FULL_UNRESOLVED, STALL_FULL_WORKING});
  endfunction

  function longint stall_total();
    longint sum = 0;
    for (int c = 0; c < STALL_CAUSES; c++) begin
      if (!counts_as_commit(avc_stall_cause_e'(c))) continue;
      for (int fu = 0; fu < NUM_FUS; fu++) sum += stalls[fu][c];
      sum += dispatch_lost[c];
    end
    return sum;
  endfunction

  function longint busy_total();
    longint sum = 0;
    foreach (busy[fu]) sum += busy[fu];
    return sum;
  endfunction

  function real figure();
    if (busy_total() == 0) return 100.0;
    return 100.0 * real'(stall_total()) / real'(busy_total());
  endfunction

  // Same stalls over the cycles with a request up or a completion pending only
  function real narrow_figure();
    longint sum = 0;
    foreach (narrow_busy[fu]) sum += narrow_busy[fu];
    if (sum == 0) return 100.0;
    return 100.0 * real'(stall_total()) / real'(sum);
  endfunction

  function string figure_text();
    return $sformatf("commit stalls: %0.2f%% of FU busy cycles (%0d stall cycles, %0d busy cycles, target 2%%)",
                     figure(), stall_total(), busy_total());
  endfunction

  function string cause_name(avc_stall_cause_e cause);
    case (cause)
      STALL_UNRESOLVED: return "unresolved by the scalar core (left out)";
      STALL_RESOLVE_LATENCY: return "horizon presented, resolution not yet registered";
      STALL_RESERVED: return "reserved slot held";
      STALL_OLDER_MEMORY: return "older memory entry still translating";
      STALL_CLEAR_LATENCY: return "older memory entry cleared in the last two cycles";
      STALL_FRONTIER: return "load frontier below the group";
      STALL_OTHER: return "every condition met";
      STALL_FULL_FINISHED: return "full table, head finished and not retired";
      STALL_FULL_UNRESOLVED: return "full table, head finished and unresolved (left out)";
      default: return "full table, head still working (left out)";
    endcase
  endfunction

  virtual function void final_check(avc_env env);
    string names[NUM_FUS] = '{"load", "store", "mac", "alu", "perm"};
    $display("%s", figure_text());
    for (int fu = 0; fu < NUM_FUS; fu++) begin
      string line = "";
      for (int c = 0; c < STALL_CAUSES; c++)
        if (stalls[fu][c] > 0) line = {line, $sformatf(", %s %0d", cause_name(avc_stall_cause_e'(c)), stalls[fu][c])};
      $display("commit stalls: FU %0d (%s) busy %0d%s", fu, names[fu], busy[fu], line);
    end
    for (int c = STALL_FULL_FINISHED; c < STALL_CAUSES; c++)
      $display("commit stalls: dispatch refused, %s: %0d cycles", cause_name(avc_stall_cause_e'(c)), dispatch_lost[c]);
    $display("commit stalls: %0.2f%% of the cycles with a request up or a completion pending, groups in the pipelines not counted",
             narrow_figure());
    $display("commit stalls: loads in flight %0.1f on average, %0d at most; table %0.1f entries on average",
             samples > 0 ? real'(load_sum) / real'(samples) : 0.0, load_peak,
             samples > 0 ? real'(entry_sum) / real'(samples) : 0.0);
    $display("commit stalls: translation reports at most %0d cycles after dispatch, %0d past the window of %0d",
             xlate_worst, xlate_late, xlate_window);

    env.sb.check(generated >= total && env.sb.retired == generated,
                 $sformatf("%0d instructions generated for %0d, %0d retired", generated, total, env.sb.retired));
    env.sb.check(xlate_late == 0, $sformatf("%0d translation reports came later than %0d cycles after dispatch, so the stall figure does not hold",
                                            xlate_late, xlate_window));
    env.sb.check(busy_total() > 0, "no FU busy cycle was measured");
    env.sb.check(figure() < target_pct, figure_text());
  endfunction
endclass

// Shared steps of the settled query and retirement tests
class avc_commit_dir_base extends avc_dir_trap_base;
  // Settled query and flush as seen on the pins
  int query_cycles[$];
  scalar_tag_t query_seen[$];
  bit settled_seen[int];
  int flush_cycles[$];
  int query_start;
  scalar_tag_t query_tag;

  virtual function void configure(avc_env env);
    trap_knobs(env);
    env.knobs.stag_gap_max = 1;
    env.knobs.stall_cycles = 1000;
    env.knobs.fu_age_order = 1'b1;
  endfunction

  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    super.observe(env, in, out);
    if (in.rst_n !== 1'b1) return;
    settled_seen[env.cycle] = out.flagq_settled === 1'b1;
    if (in.flagq_valid === 1'b1) begin
      query_cycles.push_back(env.cycle);
      query_seen.push_back(in.flagq_stag);
    end
    if (in.flush_valid === 1'b1) flush_cycles.push_back(env.cycle);
  endfunction

  // Scalar tag of a non-vector instruction between the vector ones
  function scalar_tag_t gap_tag(avc_env env);
    scalar_tag_t tag = env.scalar.next_stag;
    env.scalar.next_stag = stag_add(tag, 1);
    return tag;
  endfunction

  function avc_instr flagged(op_class_e cls, eew_e eew, int vl, bit fp, bit sat, bit hold = 1'b0);
    avc_instr instr = avc_instr::arith(cls, eew, vl);
    instr.flag_fp = fp;
    instr.flag_sat = sat;
    instr.hold_requests = hold;
    return instr;
  endfunction

  // Directed completion order and flags, one {fflags, vxsat} per tracked group
  function void set_flags(avc_instr instr, logic [5:0] flags[$]);
    instr.cpl_order.delete();
    instr.cpl_flags = flags;
    for (int k = 0; k < MAX_GROUPS; k++) if (instr.group_mask[k]) instr.cpl_order.push_back(k);
  endfunction

  // OR of the directed flags over the tracked groups whose first element is below the stop
  function logic [5:0] flags_below(avc_instr instr, logic [5:0] flags[$], int stop);
    logic [5:0] sum = '0;
    int index = 0;
    for (int k = 0; k < MAX_GROUPS; k++) begin
      if (!instr.group_mask[k]) continue;
      if ((k / instr.nf) * elems_per_group(instr.eew) < stop) sum |= flags[index];
      index++;
    end
    return sum;
  endfunction

  function void expect_flags(avc_env env, avc_instr instr, logic [5:0] flags, string what);
    expect_true(env, instr.retired && instr.ret.fflags == flags[5:1] && instr.ret.vxsat == flags[0],
                $sformatf("%s: record fflags %b vxsat %b, expected %b %b: %s", what, instr.ret.fflags,
                          instr.ret.vxsat, flags[5:1], flags[0], instr.describe()));
  endfunction

  task wait_resolved(avc_env env, avc_instr instr);
    avc_trap_entry e;
    env.wait_dispatched(instr);
    forever begin
      e = env.model.entry_of(int'(instr.tag));
      if (e == null || e.instr != instr || e.resolved_cycle < env.cycle) break;
      env.wait_cycles(1);
    end
  endtask

  // Present a query from the next driven cycle; it is held until settled
  function void start_query(avc_env env, scalar_tag_t tag);
    query_start = env.cycle;
    query_tag = tag;
    env.scalar.query(tag);
  endfunction

  function int first_query();
    foreach (query_cycles[i])
      if (query_cycles[i] >= query_start && query_seen[i] == query_tag) return query_cycles[i];
    return NEVER;
  endfunction

  // First cycle after the query's first one with settled high, or NEVER after the limit
  function int settle_cycle(int first);
    if (first == NEVER) return NEVER;
    for (int c = first + 1; settled_seen.exists(c); c++) if (settled_seen[c]) return c;
    return NEVER;
  endfunction

  // A query that never settles is dropped, so the run can drain and report
  task wait_settle(avc_env env, int limit, string what, output int first, output int settle);
    for (int i = 0; i < limit && settle_cycle(first_query()) == NEVER; i++) env.wait_cycles(1);
    first = first_query();
    settle = settle_cycle(first);
    if (settle != NEVER) return;
    expect_true(env, 1'b0, $sformatf("%s: query %0d presented from cycle %0d not settled after %0d cycles", what,
                                     query_tag, first, limit));
    foreach (env.scalar.query_tags[i])
      if (env.scalar.query_tags[i] == query_tag && env.scalar.query_owner[i] == null) begin
        env.scalar.query_tags.delete(i);
        env.scalar.query_owner.delete(i);
        break;
      end
  endtask

  function bit in_flight_at(avc_instr instr, int cycle);
    return instr.dispatched && instr.disp_cycle < cycle && (!instr.retired || instr.ret_cycle > cycle) &&
        (!instr.squashed || instr.kill_cycle >= cycle);
  endfunction
endclass

// Settled query against older and younger flag producers
class avc_dir_settled_age_test extends avc_commit_dir_base;
  `avc_register_test(avc_dir_settled_age_test, "dir_settled_age")

  int rounds = 3;

  virtual function void configure(avc_env env);
    super.configure(env);
    env.scalar.resolve_auto = 1'b0;
  endfunction

  // Move the horizon by hand and let it take effect
  task resolve(avc_env env, avc_instr instr);
    env.scalar.resolve_to(instr.stag);
    env.wait_cycles(2);
  endtask

  task finish(avc_env env, avc_instr last);
    if (last != null && last.dispatched && !last.squashed) resolve(env, last);
    env.wait_idle();
  endtask

  // Only younger producers in flight, unresolved and requesting, beside an older entry without flags
  task younger_only(avc_env env, bit sat);
    avc_instr older = flagged(FU_ALU, EEW_32, 16, 1'b0, 1'b0, 1'b1);
    avc_instr young_fp = flagged(FU_MAC, EEW_32, 16, 1'b1, 1'b0);
    avc_instr young_sat = flagged(FU_ALU, EEW_16, 32, 1'b0, 1'b1);
    scalar_tag_t tag;
    int first;
    int settle;
    string what = "younger producers only";
    env.wait_idle();
    env.scalar.push(older);
    tag = gap_tag(env);
    env.scalar.push(sat ? young_sat : young_fp);
    env.scalar.push(sat ? young_fp : young_sat);
    env.wait_dispatched(young_sat);
    env.wait_dispatched(young_fp);
    resolve(env, older);
    start_query(env, tag);
    wait_settle(env, 30, what, first, settle);
    $display("cycle %0d: %s: query %0d in %0d settled in %0d", env.cycle, what, tag, first, settle);
    expect_true(env, settle == first + 1, $sformatf("%s: query %0d in cycle %0d settled in %0d, expected the next cycle",
                                                    what, tag, first, settle));
    expect_true(env, in_flight_at(young_fp, first) && in_flight_at(young_sat, first) && in_flight_at(older, first),
                $sformatf("%s: scenario missed, producers not in flight at the query in %0d", what, first));
    older.hold_requests = 1'b0;
    finish(env, sat ? young_fp : young_sat);
    figures.push_back($sformatf("%s: settled %0d cycle after the query", what, settle - first));
  endtask

  // Older producer that retires while the query is held; its own retire cycle still holds it
  task older_retires(avc_env env, bit sat);
    avc_instr older = sat ? flagged(FU_ALU, EEW_8, 64, 1'b0, 1'b1, 1'b1) : flagged(FU_MAC, EEW_64, 8, 1'b1, 1'b0, 1'b1);
    avc_instr young = flagged(FU_MAC, EEW_32, 8, 1'b1, 1'b1);
    scalar_tag_t tag;
    int first;
    int settle;
    int retire;
    string what = sat ? "older vxsat producer retires" : "older fflags producer retires";
    env.wait_idle();
    env.scalar.push(older);
    tag = gap_tag(env);
    env.scalar.push(young);
    env.wait_dispatched(young);
    resolve(env, older);
    start_query(env, tag);
    env.wait_cycles(urange(4, 10));
    older.hold_requests = 1'b0;
    wait_settle(env, 100, what, first, settle);
    retire = older.ret_cycle - env.model.ret_lag;
    $display("cycle %0d: %s: query %0d from %0d, producer retired in %0d, settled in %0d", env.cycle, what, tag,
             first, retire, settle);
    expect_true(env, older.retired && settle == older.ret_cycle + 1,
                $sformatf("%s: settled in %0d, producer retired in %0d with its record in %0d, expected %0d",
                          what, settle, retire, older.ret_cycle, older.ret_cycle + 1));
    expect_true(env, first < retire, $sformatf("%s: scenario missed, query from %0d, retirement in %0d", what,
                                               first, retire));
    expect_true(env, in_flight_at(young, settle), {what, ": scenario missed, younger producer gone: ", young.describe()});
    finish(env, young);
    figures.push_back($sformatf("%s: settled %0d cycles after the retire record", what, settle - older.ret_cycle));
  endtask

  // Older producer removed by a flush in the cycle of a held query
  task older_flushed(avc_env env);
    avc_instr plain = flagged(FU_ALU, EEW_32, 8, 1'b0, 1'b0);
    avc_instr older = flagged(FU_MAC, EEW_32, 16, 1'b1, 1'b0, 1'b1);
    avc_instr young = flagged(FU_ALU, EEW_32, 16, 1'b0, 1'b1);
    scalar_tag_t branch;
    scalar_tag_t tag;
    int first;
    int settle;
    int flush;
    string what = "older producer flushed";
    env.wait_idle();
    env.scalar.push(plain);
    branch = gap_tag(env);
    env.scalar.push(older);
    tag = gap_tag(env);
    env.scalar.push(young);
    env.wait_dispatched(young);
    resolve(env, plain);
    start_query(env, tag);
    env.wait_cycles(urange(3, 8));
    env.scalar.flush(branch);
    wait_settle(env, 30, what, first, settle);
    flush = flush_cycles.size() > 0 ? flush_cycles[$] : NEVER;
    $display("cycle %0d: %s: query %0d from %0d, flush %0d in %0d, settled in %0d", env.cycle, what, tag, first,
             branch, flush, settle);
    expect_true(env, older.squashed && older.kill_cycle == flush && young.squashed,
                $sformatf("%s: producer squashed %0b in %0d, flush in %0d", what, older.squashed, older.kill_cycle,
                          flush));
    expect_true(env, settle == flush + 2,
                $sformatf("%s: flush in %0d, settled in %0d, expected %0d", what, flush, settle, flush + 2));
    expect_true(env, first < flush, $sformatf("%s: scenario missed, query from %0d", what, first));
    finish(env, null);
    figures.push_back($sformatf("%s: settled %0d cycles after the flush", what, settle - flush));
  endtask

  // Older producer removed by the trap of an older load
  task older_trapped(avc_env env);
    avc_instr load = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, 16);
    avc_instr older = flagged(FU_MAC, EEW_16, 32, 1'b1, 1'b0, 1'b1);
    avc_instr young = flagged(FU_MAC, EEW_16, 32, 1'b1, 1'b0);
    scalar_tag_t tag;
    int first;
    int settle;
    string what = "older producer killed by a trap";
    env.wait_idle();
    load.xlate_manual = 1'b1;
    env.scalar.push(load);
    env.scalar.push(older);
    tag = gap_tag(env);
    env.scalar.push(young);
    env.wait_dispatched(young);
    resolve(env, older);
    start_query(env, tag);
    env.wait_cycles(urange(3, 8));
    env.lsu.inject(load, avc_instr::xlate_fault(0, CAUSE_LOAD_PAGE, 64'h4000));
    wait_settle(env, 30, what, first, settle);
    $display("cycle %0d: %s: query %0d from %0d, event in %0d, settled in %0d", env.cycle, what, tag, first,
             load.event_cycle, settle);
    expect_event(env, load, ANS_TRAP, 0, 16, CAUSE_LOAD_PAGE, 64'h4000, what);
    expect_squashed(env, older, load.event_cycle - 1, what);
    expect_squashed(env, young, load.event_cycle - 1, what);
    expect_true(env, load.event_cycle > 0 && settle == load.event_cycle + 1,
                $sformatf("%s: event in %0d, settled in %0d, expected %0d", what, load.event_cycle, settle,
                          load.event_cycle + 1));
    expect_true(env, first < load.event_cycle - 1, $sformatf("%s: scenario missed, query from %0d", what, first));
    finish(env, null);
    expect_record(env, load, RET_TRAPPED, 0, 16, what);
    figures.push_back($sformatf("%s: settled %0d cycles after the event", what, settle - load.event_cycle));
  endtask

  // A younger producer stays unresolved until the access executes, so only older ones may hold the query
  task younger_unresolved(avc_env env);
    avc_instr older = flagged(FU_MAC, EEW_32, 32, 1'b1, 1'b0, 1'b1);
    avc_instr young = flagged(FU_PERM, EEW_32, 16, 1'b1, 1'b0);
    avc_instr sat = flagged(FU_ALU, EEW_16, 16, 1'b0, 1'b1);
    scalar_tag_t tag;
    int first;
    int settle;
    string what = "younger producer unresolved until the access";
    env.wait_idle();
    env.scalar.push(older);
    tag = gap_tag(env);
    env.scalar.push(young);
    env.scalar.push(sat);
    env.wait_dispatched(sat);
    resolve(env, older);
    start_query(env, tag);
    env.wait_cycles(urange(6, 12));
    older.hold_requests = 1'b0;
    wait_settle(env, 200, what, first, settle);
    $display("cycle %0d: %s: query %0d from %0d, older record in %0d, settled in %0d", env.cycle, what, tag,
             first, older.ret_cycle, settle);
    expect_true(env, older.retired && settle == older.ret_cycle + 1,
                $sformatf("%s: settled in %0d, older record in %0d", what, settle, older.ret_cycle));
    expect_true(env, in_flight_at(young, settle) && in_flight_at(sat, settle),
                {what, ": scenario missed, a younger producer left before the query settled"});
    finish(env, sat);
    expect_true(env, young.retired && sat.retired, {what, ": younger producers never retired"});
    figures.push_back($sformatf("%s: settled %0d cycles after the older record", what, settle - older.ret_cycle));
  endtask

  // An older producer dispatched in the query cycle is not counted by that query
  task dispatch_in_query_cycle(avc_env env);
    avc_instr older = flagged(FU_MAC, EEW_32, 16, 1'b1, 1'b0, 1'b1);
    scalar_tag_t tag;
    int first;
    int settle;
    string what = "older producer dispatched in the query cycle";
    env.wait_idle();
    env.scalar.pause_until = env.cycle + 2;
    env.scalar.push(older);
    tag = gap_tag(env);
    env.wait_cycles(2);
    start_query(env, tag);
    wait_settle(env, 30, what, first, settle);
    env.wait_cycles(2);
    $display("cycle %0d: %s: query %0d in %0d, dispatch in %0d, settled in %0d", env.cycle, what, tag, first,
             older.disp_cycle, settle);
    expect_true(env, older.disp_cycle == first,
                $sformatf("%s: scenario missed, dispatch in %0d, query from %0d", what, older.disp_cycle, first));
    expect_true(env, settle == first + 1,
                $sformatf("%s: query in %0d settled in %0d, expected the next cycle", what, first, settle));
    expect_true(env, settled_seen.exists(first + 2) && !settled_seen[first + 2],
                $sformatf("%s: the query of cycle %0d, with the producer valid, settled", what, first + 1));
    older.hold_requests = 1'b0;
    finish(env, older);
    figures.push_back($sformatf("%s: settled the next cycle", what));
  endtask

  virtual task run(avc_env env);
    for (int round = 0; round < rounds; round++) begin
      $display("cycle %0d: round %0d, next scalar tag %0d", env.cycle, round, env.scalar.next_stag);
      younger_only(env, round % 2);
      older_retires(env, round % 2);
      older_flushed(env);
      older_trapped(env);
      younger_unresolved(env);
      dispatch_in_query_cycle(env);
    end
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    print_figures(env);
    env.sb.check(env.scalar.queries_done >= 6 * rounds,
                 $sformatf("%0d queries settled, expected %0d", env.scalar.queries_done, 6 * rounds));
  endfunction
endclass

// Retire records for every outcome, the reserved slot and dispatch into a retiring slot
class avc_dir_retire_corners_test extends avc_commit_dir_base;
  `avc_register_test(avc_dir_retire_corners_test, "dir_retire_corners")

  function logic [5:0] random_flags();
    return 6'($urandom());
  endfunction

  function void random_list(avc_instr instr, ref logic [5:0] flags[$]);
    flags.delete();
    for (int k = 0; k < MAX_GROUPS; k++) if (instr.group_mask[k]) flags.push_back(random_flags());
  endfunction

  // Complete with flags from every group
  task complete_with_flags(avc_env env);
    avc_instr mac = flagged(FU_MAC, EEW_32, 32, 1'b1, 1'b0);
    avc_instr alu = flagged(FU_ALU, EEW_8, 100, 1'b0, 1'b1);
    logic [5:0] mac_flags[$];
    logic [5:0] alu_flags[$];
    string what = "complete";
    env.wait_idle();
    random_list(mac, mac_flags);
    alu_flags = '{6'b000000, 6'b000001, 6'b000000, 6'b000000};
    set_flags(mac, mac_flags);
    set_flags(alu, alu_flags);
    void'(send(env, mac));
    void'(send(env, alu));
    env.wait_idle();
    expect_record(env, mac, RET_COMPLETE, 0, 32, what);
    expect_record(env, alu, RET_COMPLETE, 0, 100, what);
    expect_flags(env, mac, flags_below(mac, mac_flags, mac.evl), what);
    expect_flags(env, alu, flags_below(alu, alu_flags, alu.evl), what);
  endtask

  // Trap inside group 2 of a load: the partial group keeps its flags, the groups above have none
  task trapped_load(avc_env env);
    avc_instr load = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, 32);
    logic [5:0] flags[$];
    string what = "trapped load, stop inside group 2";
    env.wait_idle();
    load.flag_fp = 1'b1;
    load.xlate_manual = 1'b1;
    flags = '{6'b000010, 6'b000100, 6'b001001, 6'b110000};
    set_flags(load, flags);
    void'(send(env, load));
    wait_resolved(env, load);
    env.lsu.inject(load, avc_instr::xlate_range(0, 19));
    env.lsu.inject(load, avc_instr::xlate_fault(20, CAUSE_LOAD_ACCESS, 64'h1234));
    env.wait_idle();
    expect_event(env, load, ANS_TRAP, 20, 32, CAUSE_LOAD_ACCESS, 64'h1234, what);
    expect_record(env, load, RET_TRAPPED, 20, 32, what);
    expect_flags(env, load, flags_below(load, flags, 20), what);
    expect_true(env, load.ret_cycle > load.event_cycle, {what, ": record not after the event"});
  endtask

  // Fault-only-first: trim at a later element, trap at element 0
  task fault_only_first(avc_env env);
    avc_instr trim = avc_instr::mem(FU_LOAD, MEM_FOF, EEW_16, 64);
    avc_instr trap = avc_instr::mem(FU_LOAD, MEM_FOF, EEW_16, 40);
    logic [5:0] flags[$];
    string what = "fault-only-first";
    env.wait_idle();
    trim.flag_fp = 1'b1;
    trim.xlate_manual = 1'b1;
    flags = '{6'b100000, 6'b000011, 6'b010000, 6'b001000};
    set_flags(trim, flags);
    void'(send(env, trim));
    wait_resolved(env, trim);
    env.lsu.inject(trim, avc_instr::xlate_range(0, 36));
    env.lsu.inject(trim, avc_instr::xlate_fault(37, CAUSE_LOAD_PAGE, 64'h37));
    env.wait_idle();
    expect_event(env, trim, ANS_TRIM, 0, 37, '0, '0, {what, " trim"});
    expect_record(env, trim, RET_TRIMMED, 0, 37, {what, " trim"});
    expect_flags(env, trim, flags_below(trim, flags, 37), {what, " trim"});

    trap.xlate_manual = 1'b1;
    void'(send(env, trap));
    wait_resolved(env, trap);
    env.lsu.inject(trap, avc_instr::xlate_fault(0, CAUSE_LOAD_MISALIGNED, 64'h1));
    env.wait_idle();
    expect_event(env, trap, ANS_TRAP, 0, 40, CAUSE_LOAD_MISALIGNED, 64'h1, {what, " trap at 0"});
    expect_record(env, trap, RET_TRAPPED, 0, 40, {what, " trap at 0"});
    expect_flags(env, trap, '0, {what, " trap at 0"});
  endtask

  // Store granted whole before its trap, so it owes groups above the stop and takes the reserved
  // slot; entries without groups then fill the table and retire one a cycle after it
  task reserved_first(avc_env env);
    avc_instr store = avc_instr::mem(FU_STORE, MEM_UNIT, EEW_32, 32);
    avc_instr fresh[$];
    avc_dir_record record;
    logic [5:0] flags[$];
    int granted;
    int retire;
    string what = "trapped store in the reserved slot";
    env.wait_idle();
    store.flag_fp = 1'b1;
    store.xlate_manual = 1'b1;
    store.cpl_wait = 30;
    flags = '{6'b000010, 6'b000100, 6'b001000, 6'b110001};
    set_flags(store, flags);
    record = send(env, store);
    wait_resolved(env, store);
    for (int i = 0; i < 40 && granted < 4; i++) begin
      granted = 0;
      for (int k = 0; k < 4; k++) if (record.grant[k] != NEVER) granted++;
      env.wait_cycles(1);
    end
    env.lsu.inject(store, avc_instr::xlate_range(0, 19));
    env.lsu.inject(store, avc_instr::xlate_fault(20, CAUSE_STORE_PAGE, 64'h2000));
    while (store.event_cycle < 0) env.wait_cycles(1);

    for (int i = 0; i < NUM_ENTRIES; i++) fresh.push_back(no_groups(i));
    foreach (fresh[i]) void'(send(env, fresh[i]));
    env.wait_idle();
    retire = store.ret_cycle - env.model.ret_lag;
    $display("cycle %0d: %s: %0d groups granted before the event in %0d, record in %0d", env.cycle, what,
             granted, store.event_cycle, store.ret_cycle);
    expect_true(env, granted == 4, $sformatf("%s: scenario missed, %0d groups granted before the fault", what, granted));
    expect_event(env, store, ANS_TRAP, 20, 32, CAUSE_STORE_PAGE, 64'h2000, what);
    expect_record(env, store, RET_TRAPPED, 20, 32, what);
    expect_flags(env, store, flags_below(store, flags, 20), what);
    expect_true(env, env.model.reserved_count > 0, {what, ": the model saw no reserved slot"});
    expect_true(env, fresh[NUM_ENTRIES - 2].disp_cycle < retire,
                $sformatf("%s: scenario missed, fifteenth entry dispatched in %0d", what, fresh[NUM_ENTRIES - 2].disp_cycle));
    expect_true(env, fresh[NUM_ENTRIES - 1].disp_cycle == retire && fresh[NUM_ENTRIES - 1].tag == store.tag,
                $sformatf("%s: sixteenth entry dispatched in %0d with tag %0d, reserved tag %0d retired in %0d",
                          what, fresh[NUM_ENTRIES - 1].disp_cycle, fresh[NUM_ENTRIES - 1].tag, store.tag, retire));
    foreach (fresh[i]) begin
      expect_true(env, fresh[i].retired && fresh[i].ret_cycle == store.ret_cycle + 1 + i,
                  $sformatf("%s: entry %0d behind it has its record in %0d, expected %0d: %s", what, i,
                            fresh[i].ret_cycle, store.ret_cycle + 1 + i, fresh[i].describe()));
      expect_record(env, fresh[i], RET_COMPLETE, 0, fresh[i].vl, "entry without groups");
      expect_flags(env, fresh[i], '0, "entry without groups");
    end
  endtask

  // Entries that track no group: vl 0, and vstart at or above vl
  function avc_instr no_groups(int index);
    avc_instr instr;
    case (index % 8)
      0: instr = flagged(FU_ALU, EEW_32, 0, 1'b0, 1'b1);
      1: instr = avc_instr::arith(FU_ALU, EEW_32, 8, 10);
      2: instr = avc_instr::arith(FU_MAC, EEW_16, 0, 0, GRP_SINGLE);
      3: instr = avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_8, 8, 12);
      4: instr = avc_instr::mem(FU_STORE, MEM_UNIT, EEW_64, 0);
      5: instr = avc_instr::mem(FU_LOAD, MEM_MASK, EEW_8, 0);
      6: instr = avc_instr::mem(FU_LOAD, MEM_STRIDED, EEW_16, 16, 16);
      default: instr = avc_instr::arith(FU_PERM, EEW_64, 4, 4);
    endcase
    if (index % 8 == 1) instr.flag_sat = 1'b1;
    if (index % 8 == 7) instr.flag_fp = 1'b1;
    return instr;
  endfunction

  // vl 0 with groups: whole-register load and a scalar move; every record has vstart 0 and its own vl
  task zero_vl(avc_env env);
    avc_instr whole = avc_instr::mem(FU_LOAD, MEM_WHOLE, EEW_32, 0, 0, 2);
    avc_instr move = avc_instr::arith(FU_MAC, EEW_64, 0, 0, GRP_SCALAR);
    avc_instr resumed = avc_instr::mem(FU_STORE, MEM_UNIT, EEW_16, 20, 20);
    avc_instr past = avc_instr::arith(FU_MAC, EEW_32, 8, 200);
    logic [5:0] move_flags[$];
    string what = "vl 0 and vstart at or above vl";
    env.wait_idle();
    move.flag_fp = 1'b1;
    past.flag_fp = 1'b1;
    move_flags = '{6'b001100};
    set_flags(move, move_flags);
    void'(send(env, whole));
    void'(send(env, move));
    void'(send(env, resumed));
    void'(send(env, past));
    env.wait_idle();
    expect_true(env, whole.group_mask == 8'b00000011 && move.group_mask == 8'b00000001 &&
                resumed.group_mask == '0 && past.group_mask == '0,
                {what, ": scenario missed, unexpected group sets"});
    expect_record(env, whole, RET_COMPLETE, 0, 0, what);
    expect_record(env, move, RET_COMPLETE, 0, 0, what);
    expect_record(env, resumed, RET_COMPLETE, 0, 20, what);
    expect_record(env, past, RET_COMPLETE, 0, 8, what);
    expect_flags(env, move, move_flags[0], what);
    expect_flags(env, past, '0, what);
  endtask

  // Full table retiring one a cycle, each slot taken by a dispatch in its retire cycle
  task retire_stream(avc_env env);
    avc_instr head = flagged(FU_MAC, EEW_32, 8, 1'b1, 1'b0, 1'b1);
    avc_instr table_entries[$];
    avc_instr refill[$];
    avc_dir_record records[$];
    bit done;
    string what = "one retirement a cycle with dispatch into the retiring slot";
    env.wait_idle();
    table_entries.push_back(head);
    for (int i = 1; i < NUM_ENTRIES; i++)
      table_entries.push_back(i % 3 == 0 ? avc_instr::mem(FU_STORE, MEM_UNIT, EEW_32, 8) :
                              flagged(i % 2 ? FU_ALU : FU_PERM, EEW_32, 8, 1'b0, i % 2));
    for (int i = 0; i < NUM_ENTRIES; i++) refill.push_back(flagged(FU_ALU, EEW_16, 16, 1'b0, 1'b0));
    foreach (table_entries[i]) records.push_back(send(env, table_entries[i]));
    foreach (refill[i]) void'(send(env, refill[i]));

    // Let every entry behind the held head complete
    for (int i = 0; i < 200 && !done; i++) begin
      done = 1'b1;
      for (int k = 1; k < NUM_ENTRIES; k++) if (records[k].cpl[0] == NEVER) done = 1'b0;
      env.wait_cycles(1);
    end
    env.wait_cycles(3);
    expect_true(env, done && !refill[0].dispatched, {what, ": scenario missed, table not full and finished behind the head"});
    head.hold_requests = 1'b0;
    env.wait_idle();

    foreach (table_entries[i]) begin
      avc_instr entry = table_entries[i];
      expect_true(env, entry.retired && entry.ret_cycle == head.ret_cycle + i,
                  $sformatf("%s: entry %0d has its record in %0d, expected %0d", what, i, entry.ret_cycle,
                            head.ret_cycle + i));
      expect_true(env, refill[i].disp_cycle == entry.ret_cycle - env.model.ret_lag && refill[i].tag == entry.tag,
                  $sformatf("%s: entry %0d tag %0d retired in %0d, next dispatch in %0d with tag %0d", what, i,
                            entry.tag, entry.ret_cycle - env.model.ret_lag, refill[i].disp_cycle, refill[i].tag));
      expect_record(env, entry, RET_COMPLETE, 0, 8, what);
    end
    figures.push_back($sformatf("%s: %0d records in %0d cycles", what, NUM_ENTRIES,
                                table_entries[$].ret_cycle - head.ret_cycle + 1));
  endtask

  virtual task run(avc_env env);
    $display("cycle %0d: complete records with flags", env.cycle);
    complete_with_flags(env);
    $display("cycle %0d: trapped load", env.cycle);
    trapped_load(env);
    $display("cycle %0d: fault-only-first trim and trap", env.cycle);
    fault_only_first(env);
    $display("cycle %0d: reserved slot retiring first", env.cycle);
    reserved_first(env);
    $display("cycle %0d: vl 0 and vstart at or above vl", env.cycle);
    zero_vl(env);
    $display("cycle %0d: one retirement a cycle into a full table", env.cycle);
    retire_stream(env);
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    print_figures(env);
  endfunction
endclass
