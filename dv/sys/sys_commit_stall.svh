// Commit-stall figure through the memory address unit beside the translation model's

typedef enum int {
  SYS_STALL_UNRESOLVED,
  SYS_STALL_RESOLVE_LATENCY,
  SYS_STALL_RESERVED,
  SYS_STALL_OLDER_MEMORY,
  SYS_STALL_CLEAR_LATENCY,
  SYS_STALL_FRONTIER,
  SYS_STALL_OTHER,
  SYS_STALL_FULL_FINISHED,
  SYS_STALL_FULL_UNRESOLVED,
  SYS_STALL_FULL_WORKING,
  SYS_STALL_CAUSES
} sys_stall_cause_e;

// Busy and stalled FU cycles of one run of the program
class sys_stall_meter;
  string name;
  longint busy[NUM_FUS];
  longint stalls[NUM_FUS][SYS_STALL_CAUSES];
  longint dispatch_lost[SYS_STALL_CAUSES];
  int xlate_worst;
  longint xlate_sum;
  int xlate_count;
  int retired;
  int cycles;

  function new(string name);
    this.name = name;
  endfunction

  static function bit counts_as_commit(sys_stall_cause_e cause);
    return !(cause inside {SYS_STALL_UNRESOLVED, SYS_STALL_FULL_UNRESOLVED, SYS_STALL_FULL_WORKING});
  endfunction

  function longint stall_total();
    longint sum = 0;
    for (int c = 0; c < SYS_STALL_CAUSES; c++) begin
      if (!counts_as_commit(sys_stall_cause_e'(c))) continue;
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

  function longint by_cause(sys_stall_cause_e cause);
    longint sum = dispatch_lost[cause];
    for (int fu = 0; fu < NUM_FUS; fu++) sum += stalls[fu][cause];
    return sum;
  endfunction
endclass

// The commit_stall program of the VCU bench, run once with its translation model and then,
// after a reset, once more through the memory address unit with TLB hits and a ready memory port.
// The second run replaces the 20-cycle load latency with the memory model's returns.
class avc_sys_commit_stall_test extends avc_sys_test;
  `avc_register_test(avc_sys_commit_stall_test, "sys_commit_stall")

  int latency[NUM_FUS];
  int resolve_max = 3;
  int xlate_window = 3;
  int total = 3000;
  real target_pct = 2.0;

  // Program, with the index of each consumer's producer
  avc_instr listing[$];
  int producer_index[$];

  // Run in progress
  int phase;
  int emitted;
  avc_instr issued[$];
  avc_instr undispatched[$];
  avc_instr consumers[$];
  avc_instr producers[$];
  avc_instr tag_owner[NUM_ENTRIES];
  bit horizon_valid;
  scalar_tag_t horizon;
  sys_stall_meter meters[2];
  mau_env menv;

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
    env.knobs.max_cycles = 100000;
    env.knobs.progress_every = 0;
    meters[0] = new("translation model");
    meters[1] = new("memory address unit, TLB hits");
    through_mau = 1'b0;
    while (listing.size() < total) push_strip();
    $display("commit stall mix: %0d instructions, FU latencies %0d/%0d/%0d/%0d/%0d, resolution within %0d cycles",
             listing.size(), latency[0], latency[1], latency[2], latency[3], latency[4], resolve_max);
  endfunction

  // TLB hits, a ready memory port and no fault, mask or misaligned element
  virtual function void configure_mau(mau_env menv);
    super.configure_mau(menv);
    this.menv = menv;
    menv.fast_ports();
    menv.knobs.misalign_pct = 0;
    menv.knobs.masked_pct = 0;
    menv.knobs.stall_cycles = 3000;
    menv.knobs.max_cycles = 100000;
    menv.apply_knobs();
  endfunction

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

  // Ascending request order, and a translation plan that ends within the window for the model
  function void prepare(avc_instr instr);
    instr.req_order.delete();
    for (int k = 0; k < MAX_GROUPS; k++) if (instr.group_mask[k]) instr.req_order.push_back(k);
  endfunction

  function void plan_xlate(avc_instr instr);
    avc_xlate_step first;
    avc_xlate_step second;
    int lo = instr.vstart;
    int hi = instr.evl - 1;
    int mid;
    if (!instr.is_memory() || instr.vstart >= instr.evl) return;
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
    return avc_instr::mem(FU_LOAD, mode, eew, vl);
  endfunction

  function avc_instr store(eew_e eew, int vl);
    return avc_instr::mem(FU_STORE, chance(80) ? MEM_UNIT : MEM_STRIDED, eew, vl);
  endfunction

  function avc_instr arith(op_class_e cls, eew_e eew, int vl, bit fp, bit sat, group_mode_e mode = GRP_RANGE);
    avc_instr instr = avc_instr::arith(cls, eew, vl, 0, mode);
    instr.flag_fp = fp;
    instr.flag_sat = sat;
    instr.no_stop = mode == GRP_SINGLE && cls == FU_PERM;
    return instr;
  endfunction

  function void add(avc_instr instr, avc_instr producer = null);
    int from = -1;
    foreach (listing[i]) if (listing[i] == producer) from = i;
    listing.push_back(instr);
    producer_index.push_back(from);
  endfunction

  // One strip of a kernel: loads at LMUL 2 and the arithmetic and stores that use them
  function void push_strip();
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
      x = load(eew, vl);
      y = load(eew, vl, chance(30) ? MEM_STRIDED : MEM_UNIT);
      a = arith(FU_MAC, eew, vl, 1'b1, 1'b0);
      add(x);
      add(y);
      add(a, y);
      if (chance(20)) add(arith(FU_PERM, eew, vl, 1'b1, 1'b0, GRP_SINGLE), a);
    end else if (kind < 60) begin
      x = load(eew, vl, MEM_STRIDED);
      y = load(eew, vl, MEM_STRIDED);
      z = load(eew, vl, MEM_STRIDED);
      a = arith(FU_MAC, eew, vl, 1'b1, 1'b0);
      add(x);
      add(y);
      add(z);
      add(a, z);
    end else if (kind < 80) begin
      x = load(eew, vl);
      y = load(eew, vl);
      a = arith(FU_MAC, eew, vl, 1'b1, 1'b0);
      add(x);
      add(y);
      add(a, y);
      add(store(eew, vl), a);
    end else if (kind < 88) begin
      eew = EEW_16;
      vl = pick_vl(eew, lmul);
      x = load(eew, vl);
      a = arith(FU_ALU, eew, vl, 1'b0, 1'b1);
      add(x);
      add(a, x);
      add(store(eew, vl), a);
    end else if (kind < 93) begin
      a = arith(FU_ALU, eew, vl, 1'b0, 1'b0);
      x = load(eew, vl, MEM_INDEXED);
      b = arith(FU_PERM, eew, vl, 1'b0, 1'b0);
      add(a);
      add(x, a);
      add(b, x);
    end else begin
      x = load(eew, vl);
      y = load(eew, vl, MEM_STRIDED);
      a = arith(FU_MAC, eew, vl, 1'b1, 1'b0);
      b = arith(FU_MAC, eew, vl, 1'b1, 1'b0);
      add(x);
      add(y);
      add(a, x);
      add(b, y);
      add(store(eew, vl), b);
    end
  endfunction

  // Copy of program instruction i for this run
  function avc_instr take(int i);
    avc_instr instr = listing[i].clone();
    instr.refetched_from = null;
    prepare(instr);
    if (!through_mau) plan_xlate(instr);
    return instr;
  endfunction

  function void emit(avc_env env);
    avc_instr instr = take(emitted);
    int from = producer_index[emitted];
    env.scalar.push(instr);
    instr.resolve_time = NEVER;
    undispatched.push_back(instr);
    issued.push_back(instr);
    if (from >= 0) begin
      consumers.push_back(instr);
      producers.push_back(issued[from]);
    end
    emitted++;
  endfunction

  virtual task run(avc_env env);
    for (phase = 0; phase < 2; phase++) begin
      through_mau = phase == 1;
      emitted = 0;
      issued.delete();
      undispatched.delete();
      consumers.delete();
      producers.delete();
      horizon_valid = 1'b0;
      $display("commit stall: run %0d, translations from the %s", phase + 1, meters[phase].name);
      while (emitted < listing.size()) begin
        while (env.scalar.stream.size() < 4 && emitted < listing.size()) emit(env);
        env.wait_cycles(1);
      end
      env.wait_idle();
      while (through_mau && menv.busy()) env.wait_cycles(1);
      meters[phase].retired = env.sb.retired;
      if (phase == 0) begin
        env.assert_reset(8);
        env.wait_cycles(12);
      end
    end
  endtask

  // Name the producer at dispatch while it is still in flight
  virtual function void drive(avc_env env, ref avc_in_t in);
    avc_instr current = env.scalar.current;
    avc_instr producer;
    super.drive(env, in);
    if (current == null || consumers.size() == 0 || consumers[0] != current) return;
    producer = producers[0];
    current.chain_valid = producer.dispatched && !producer.retired && tag_owner[producer.tag] == producer;
    current.chain_tag = producer.tag;
    in.disp.chain_valid = current.chain_valid;
    in.disp.chain_tag = current.chain_tag;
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
  endfunction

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

  function bit operands_ready(avc_env env, avc_fu_job job, avc_out_t out);
    logic [MAX_GROUPS-1:0] need;
    if (!job.instr.chain_valid) return 1'b1;
    if (env.cycle <= job.instr.disp_cycle) return 1'b0;
    need = job.instr.group_mode == GRP_SINGLE ? '1 : MAX_GROUPS'(1) << min2(job.group, MAX_GROUPS - 1);
    return (out.chain_groups[job.tag] & need) == need;
  endfunction

  // Issue one group a cycle per FU, in age order. Through the memory address unit a load group
  // asks to write once the memory model has returned its data, in place of the fixed latency.
  function void issue(avc_env env, avc_out_t out);
    for (int fu = 0; fu < NUM_FUS; fu++) begin
      avc_fu_model unit = env.fu[fu];
      int oldest = -1;
      foreach (unit.waiting[i])
        if (unit.waiting[i].ready_cycle == NEVER &&
            (oldest < 0 || unit.older_job(unit.waiting[i], unit.waiting[oldest])))
          oldest = i;
      if (oldest < 0 || !operands_ready(env, unit.waiting[oldest], out)) continue;
      if (fu == int'(FU_LOAD) && through_mau) begin
        if (data_back(unit.waiting[oldest], env.cycle)) unit.waiting[oldest].ready_cycle = env.cycle + 1;
      end else begin
        unit.waiting[oldest].ready_cycle = env.cycle + latency[fu];
      end
    end
  endfunction

  function bit data_back(avc_fu_job job, int c);
    mau_op op;
    if (!loads.op_of.exists(job.instr)) return 1'b1;
    op = loads.op_of[job.instr];
    return loads.ready_below(op, c) >= min2((job.group + 1) * elems_per_group(job.instr.eew), op.end_elem());
  endfunction

  function bit covered(avc_trap_entry e);
    return horizon_valid && stag_covered(e.disp.stag, horizon);
  endfunction

  function sys_stall_cause_e classify(avc_env env, int fu, write_req_t req);
    avc_trap_entry e = env.model.entry_of(int'(req.tag));
    int index;
    int latest = -NEVER;
    bit translating = 1'b0;
    if (e == null) return SYS_STALL_OTHER;
    if (!covered(e)) return SYS_STALL_UNRESOLVED;
    if (env.model.reserved_valid && env.model.reserved_tag != e.tag) return SYS_STALL_RESERVED;
    if (fu == int'(FU_STORE)) return SYS_STALL_OTHER;
    index = env.model.index_of(e);
    for (int i = 0; i < index; i++)
      if (env.model.table_q[i].is_mem) begin
        if (env.model.table_q[i].cleared_cycle == NEVER) translating = 1'b1;
        else latest = max2(latest, env.model.table_q[i].cleared_cycle);
      end
    if (translating) return SYS_STALL_OLDER_MEMORY;
    if (fu == int'(FU_LOAD) && e.frontier_cycle[int'(req.group)] == NEVER) return SYS_STALL_FRONTIER;
    if (e.resolved_cycle > env.cycle) return SYS_STALL_RESOLVE_LATENCY;
    if (latest >= env.cycle - 2) return SYS_STALL_CLEAR_LATENCY;
    return SYS_STALL_OTHER;
  endfunction

  function void measure(avc_env env, avc_in_t in, avc_out_t out);
    sys_stall_meter meter = meters[phase > 1 ? 1 : phase];
    meter.cycles++;
    for (int fu = 0; fu < NUM_FUS; fu++) begin
      avc_fu_model unit = env.fu[fu];
      bit active = unit.request_on || unit.writing.size() > 0 || in.cpl_valid[fu] === 1'b1;
      foreach (unit.waiting[i]) if (unit.waiting[i].ready_cycle != NEVER) active = 1'b1;
      if (active) meter.busy[fu]++;
      if (in.wr_req_valid[fu] === 1'b1 && out.wr_grant[fu] !== 1'b1) begin
        sys_stall_cause_e cause = classify(env, fu, in.wr_req[fu]);
        meter.stalls[fu][cause]++;
      end
    end
    if (in.disp_valid === 1'b1 && out.disp_ready !== 1'b1 && env.model.size() == NUM_ENTRIES) begin
      avc_trap_entry head = env.model.at(0);
      if (!head.finished()) meter.dispatch_lost[SYS_STALL_FULL_WORKING]++;
      else if (!covered(head)) meter.dispatch_lost[SYS_STALL_FULL_UNRESOLVED]++;
      else meter.dispatch_lost[SYS_STALL_FULL_FINISHED]++;
    end
    for (int p = 0; p < XLATE_PORTS; p++) begin
      avc_trap_entry e;
      int delay;
      if (in.xlate_valid[p] !== 1'b1) continue;
      e = env.model.entry_of(int'(in.xlate[p].tag));
      if (e == null) continue;
      delay = env.cycle - e.disp_cycle;
      meter.xlate_worst = max2(meter.xlate_worst, delay);
      meter.xlate_sum += delay;
      meter.xlate_count++;
    end
  endfunction

  function longint fu_stalls(int run, int fu);
    longint sum = 0;
    for (int c = 0; c < SYS_STALL_CAUSES; c++)
      if (sys_stall_meter::counts_as_commit(sys_stall_cause_e'(c))) sum += meters[run].stalls[fu][c];
    return sum;
  endfunction

  virtual function void final_check(avc_env env);
    string names[NUM_FUS] = '{"load", "store", "mac", "alu", "perm"};
    $display("commit stalls | translation model | memory address unit, TLB hits");
    $display("commit stalls | %0.2f%% (%0d of %0d) | %0.2f%% (%0d of %0d) of FU busy cycles, target 2%% with the translation model",
             meters[0].figure(), meters[0].stall_total(), meters[0].busy_total(), meters[1].figure(),
             meters[1].stall_total(), meters[1].busy_total());
    for (int c = 0; c < SYS_STALL_CAUSES; c++)
      if (meters[0].by_cause(sys_stall_cause_e'(c)) + meters[1].by_cause(sys_stall_cause_e'(c)) > 0)
        $display("commit stalls | %0d | %0d cycles, %s", meters[0].by_cause(sys_stall_cause_e'(c)),
                 meters[1].by_cause(sys_stall_cause_e'(c)), cause_name(sys_stall_cause_e'(c)));
    for (int fu = 0; fu < NUM_FUS; fu++)
      $display("commit stalls | %0d of %0d | %0d of %0d cycles, FU %0d (%s) stalled of busy", fu_stalls(0, fu),
               meters[0].busy[fu], fu_stalls(1, fu), meters[1].busy[fu], fu, names[fu]);
    $display("commit stalls | %0d | %0d cycles in the run", meters[0].cycles, meters[1].cycles);
    $display("commit stalls | %0.1f, at most %0d | %0.1f, at most %0d cycles from dispatch to a translation report",
             meters[0].xlate_count > 0 ? real'(meters[0].xlate_sum) / meters[0].xlate_count : 0.0, meters[0].xlate_worst,
             meters[1].xlate_count > 0 ? real'(meters[1].xlate_sum) / meters[1].xlate_count : 0.0, meters[1].xlate_worst);
    $display("commit stalls | | %0.2f memory accesses a cycle, %0d of them stores",
             meters[1].cycles > 0 ? real'(menv.sb.accesses) / meters[1].cycles : 0.0, menv.sb.store_accesses);
    env.sb.check(emitted == listing.size() && env.sb.retired == 2 * listing.size(),
                 $sformatf("%0d instructions in the program, %0d retired over both runs", listing.size(), env.sb.retired));
    env.sb.check(meters[0].busy_total() > 0 && meters[1].busy_total() > 0, "no FU busy cycle was measured in a run");
  endfunction

  function string cause_name(sys_stall_cause_e cause);
    case (cause)
      SYS_STALL_UNRESOLVED: return "unresolved by the scalar core (left out)";
      SYS_STALL_RESOLVE_LATENCY: return "horizon presented, resolution not yet registered";
      SYS_STALL_RESERVED: return "reserved slot held";
      SYS_STALL_OLDER_MEMORY: return "older memory entry still translating";
      SYS_STALL_CLEAR_LATENCY: return "older memory entry cleared in the last two cycles";
      SYS_STALL_FRONTIER: return "load frontier below the group";
      SYS_STALL_OTHER: return "every condition met";
      SYS_STALL_FULL_FINISHED: return "full table, head finished and not retired";
      SYS_STALL_FULL_UNRESOLVED: return "full table, head finished and unresolved (left out)";
      default: return "full table, head still working (left out)";
    endcase
  endfunction
endclass
