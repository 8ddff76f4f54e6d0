// Test plan cover points

class avc_coverage;
  localparam int CHANNELS = NUM_FUS + NUM_LANES;

  typedef enum int {
    ACCESS_UNIT,
    ACCESS_STRIDED,
    ACCESS_INDEXED,
    ACCESS_FOF,
    ACCESS_WHOLE,
    ACCESS_MASK,
    ACCESS_SEGMENT
  } access_e;

  typedef enum int {
    KILL_TRAP,
    KILL_TRIM,
    KILL_FLUSH,
    KILL_INTERRUPT,
    KILL_TRAP_FLUSH,
    KILL_TRIM_FLUSH,
    KILL_INTERRUPT_FLUSH,
    KILL_INTERRUPT_TRAP,
    KILL_FLUSH_SUPPRESSES_EVENT,
    KILL_IN_OPEN_WINDOW
  } kill_e;

  typedef enum int {
    POINT_EMPTY,
    POINT_REDUCTION,
    POINT_NO_STOP,
    POINT_LOAD,
    POINT_STORE,
    POINT_MULTI_GROUP,
    POINT_SINGLE_GROUP
  } point_e;

  typedef enum int {
    PHASE_IDLE,
    PHASE_RISING,
    PHASE_RUNNING,
    PHASE_FALLING
  } phase_e;

  typedef enum int {
    REPORT_COMPLETION,
    REPORT_TRANSLATION,
    REPORT_REQUEST
  } report_e;

  // Entries valid in the current cycle, as dispatched at the port
  bit valid[NUM_ENTRIES];
  dispatch_t entry[NUM_ENTRIES];
  int lowest_fault[NUM_ENTRIES];

  // Dispatch of the previous cycle, entered once that cycle's kill is known
  bit pending;
  vcu_tag_t pending_tag;
  dispatch_t pending_disp;

  // Pins of the previous cycle
  bit have_last;
  avc_in_t last_in;
  avc_out_t last_out;

  // Drain window and the tags killed since it opened
  int window_end = -1;
  logic [NUM_ENTRIES-1:0] window_tags;

  int suppressed_seen;
  int cycle;

  covergroup retire_cg with function sample (retire_outcome_e outcome, op_class_e op_class);
    outcome_cp: coverpoint outcome {
      bins complete = {RET_COMPLETE};
      bins interrupted = {RET_INTERRUPTED};
    }
    class_cp: coverpoint op_class {
      bins load = {FU_LOAD};
      bins store = {FU_STORE};
      bins mac = {FU_MAC};
      bins alu = {FU_ALU};
      bins perm = {FU_PERM};
    }
    outcome_by_class: cross outcome_cp, class_cp;

    // Only memory entries trap and only fault-only-first loads trim
    trapped_cp: coverpoint op_class iff (outcome == RET_TRAPPED) {
      bins load = {FU_LOAD};
      bins store = {FU_STORE};
    }
    trimmed_cp: coverpoint op_class iff (outcome == RET_TRIMMED) {bins load = {FU_LOAD};}
  endgroup

  covergroup memory_cg with function sample (access_e access, bit fault);
    access_cp: coverpoint access {
      bins unit = {ACCESS_UNIT};
      bins strided = {ACCESS_STRIDED};
      bins indexed = {ACCESS_INDEXED};
      bins fof = {ACCESS_FOF};
      bins whole = {ACCESS_WHOLE};
      bins mask = {ACCESS_MASK};
      bins segment = {ACCESS_SEGMENT};
    }
    fault_cp: coverpoint fault {
      bins none = {1'b0};
      bins fault = {1'b1};
    }
    access_by_fault: cross access_cp, fault_cp;
  endgroup

  covergroup kill_cg with function sample (kill_e source);
    source_cp: coverpoint source {
      bins trap = {KILL_TRAP};
      bins trim = {KILL_TRIM};
      bins flush = {KILL_FLUSH};
      bins interrupt = {KILL_INTERRUPT};
      bins trap_and_flush = {KILL_TRAP_FLUSH};
      bins trim_and_flush = {KILL_TRIM_FLUSH};
      bins interrupt_and_flush = {KILL_INTERRUPT_FLUSH};
      bins interrupt_and_trap = {KILL_INTERRUPT_TRAP};
      bins flush_suppresses_event = {KILL_FLUSH_SUPPRESSES_EVENT};
      bins kill_in_open_window = {KILL_IN_OPEN_WINDOW};
    }
  endgroup

  // Dispatch is held in an interrupt accept cycle, so only these sources meet one
  covergroup dispatch_kill_cg with function sample (kill_e source);
    source_cp: coverpoint source {
      bins trap = {KILL_TRAP};
      bins trim = {KILL_TRIM};
      bins flush = {KILL_FLUSH};
    }
  endgroup

  covergroup table_cg with function sample (int count, bit dispatch, bit reserved);
    count_cp: coverpoint count {
      bins empty = {0};
      bins full = {NUM_ENTRIES};
    }
    dispatch_cp: coverpoint dispatch {bins dispatch = {1'b1};}
    count_by_dispatch: cross count_cp, dispatch_cp;
    reserved_cp: coverpoint reserved iff (dispatch) {bins in_use_with_dispatch = {1'b1};}
  endgroup

  covergroup drain_cg with function sample (report_e report);
    report_cp: coverpoint report {
      bins completion = {REPORT_COMPLETION};
      bins translation = {REPORT_TRANSLATION};
      bins request = {REPORT_REQUEST};
    }
  endgroup

  covergroup vstart_cg with function sample (op_class_e op_class, bit above, bit resumed);
    class_cp: coverpoint op_class {
      bins load = {FU_LOAD};
      bins store = {FU_STORE};
      bins mac = {FU_MAC};
      bins alu = {FU_ALU};
      bins perm = {FU_PERM};
    }
    relation_cp: coverpoint above {
      bins at_vl = {1'b0};
      bins above_vl = {1'b1};
    }
    class_by_relation: cross class_cp, relation_cp;
    resumed_cp: coverpoint resumed {bins resumed_after_trap = {1'b1};}
  endgroup

  covergroup fault_cg with function sample (bit lower_later, access_e access, bit fof_event, bit trimmed);
    lower_cp: coverpoint access iff (lower_later) {
      bins indexed = {ACCESS_INDEXED};
      bins other = {ACCESS_UNIT, ACCESS_STRIDED, ACCESS_FOF, ACCESS_WHOLE, ACCESS_MASK, ACCESS_SEGMENT};
    }
    fof_cp: coverpoint trimmed iff (fof_event) {
      bins element_zero = {1'b0};
      bins later_element = {1'b1};
    }
  endgroup

  covergroup interrupt_cg with function sample (point_e point);
    point_cp: coverpoint point {
      bins empty_table = {POINT_EMPTY};
      bins reduction = {POINT_REDUCTION};
      bins no_stop = {POINT_NO_STOP};
      bins load = {POINT_LOAD};
      bins store = {POINT_STORE};
      bins multi_group_arith = {POINT_MULTI_GROUP};
    }
  endgroup

  covergroup handshake_cg with function sample (phase_e phase, bit lane);
    phase_cp: coverpoint phase {
      bins idle = {PHASE_IDLE};
      bins rising = {PHASE_RISING};
      bins running = {PHASE_RUNNING};
      bins falling = {PHASE_FALLING};
    }
    unit_cp: coverpoint lane {
      bins fu = {1'b0};
      bins lane = {1'b1};
    }
    waiting_dispatch: cross phase_cp, unit_cp;
  endgroup

  covergroup reset_cg with function sample (phase_e phase);
    phase_cp: coverpoint phase {
      bins rising = {PHASE_RISING};
      bins running = {PHASE_RUNNING};
      bins falling = {PHASE_FALLING};
    }
  endgroup

  covergroup settled_cg with function sample (bit settled);
    settled_cp: coverpoint settled {
      bins low = {1'b0};
      bins high = {1'b1};
    }
  endgroup

  function new();
    retire_cg = new();
    memory_cg = new();
    kill_cg = new();
    dispatch_kill_cg = new();
    table_cg = new();
    drain_cg = new();
    vstart_cg = new();
    fault_cg = new();
    interrupt_cg = new();
    handshake_cg = new();
    reset_cg = new();
    settled_cg = new();
    forget();
  endfunction

  function void forget();
    foreach (valid[t]) begin
      valid[t] = 1'b0;
      lowest_fault[t] = -1;
    end
    pending = 1'b0;
    window_end = -1;
    window_tags = '0;
  endfunction

  static function access_e access_of(dispatch_t d);
    if (d.mem_mode == MEM_WHOLE) return ACCESS_WHOLE;
    if (d.mem_mode == MEM_MASK) return ACCESS_MASK;
    if (d.nf_m1 != '0) return ACCESS_SEGMENT;
    case (d.mem_mode)
      MEM_STRIDED: return ACCESS_STRIDED;
      MEM_INDEXED: return ACCESS_INDEXED;
      MEM_FOF: return ACCESS_FOF;
      default: return ACCESS_UNIT;
    endcase
  endfunction

  static function phase_e phase_of(logic req, logic ack);
    if (req === 1'b1) return ack === 1'b1 ? PHASE_RUNNING : PHASE_RISING;
    return ack === 1'b1 ? PHASE_FALLING : PHASE_IDLE;
  endfunction

  // Element groups in the range of an arithmetic entry
  static function int element_groups(dispatch_t d);
    int elems = elems_per_group(d.eew);
    if (d.group_mode != GRP_RANGE) return 1;
    if (int'(d.vstart) >= int'(d.evl)) return 0;
    return (int'(d.evl) - 1) / elems - int'(d.vstart) / elems + 1;
  endfunction

  function point_e point_of(irq_accept_t accept);
    if (accept.idle) return POINT_EMPTY;
    foreach (valid[t]) begin
      dispatch_t d = entry[t];
      if (!valid[t] || d.stag != accept.stag) continue;
      if (d.op_class == FU_LOAD) return POINT_LOAD;
      if (d.op_class == FU_STORE) return POINT_STORE;
      if (d.no_stop) return d.group_mode == GRP_SINGLE ? POINT_REDUCTION : POINT_NO_STOP;
      return element_groups(d) > 1 ? POINT_MULTI_GROUP : POINT_SINGLE_GROUP;
    end
    return POINT_SINGLE_GROUP;
  endfunction

  // One cycle of pins, after the reference model has seen it
  function void sample(avc_env env, avc_in_t in, avc_out_t out, avc_instr accepted);
    bit last_live;
    bit dispatch;
    int count;
    cycle = env.cycle;
    last_live = have_last && last_in.rst_n === 1'b1;

    // Reset cut across a handshake
    if (in.rst_n !== 1'b1) begin
      if (last_live)
        for (int ch = 0; ch < CHANNELS; ch++) begin
          phase_e phase = ch < NUM_FUS ? phase_of(last_out.fu_ce_req[ch], last_in.fu_ce_ack[ch]) :
              phase_of(last_out.lane_ce_req[ch-NUM_FUS], last_in.lane_ce_ack[ch-NUM_FUS]);
          if (phase != PHASE_IDLE) reset_cg.sample(phase);
        end
      forget();
      suppressed_seen = env.model.suppressed_events;
      have_last = 1'b1;
      last_in = in;
      last_out = out;
      return;
    end

    // Retire record of the previous cycle, then its dispatch and kill
    if (out.ret_valid === 1'b1) sample_retire(out.ret);
    if (pending) begin
      valid[pending_tag] = 1'b1;
      entry[pending_tag] = pending_disp;
      lowest_fault[pending_tag] = -1;
      pending = 1'b0;
    end
    if (last_live) sample_kill(env, in, out);
    if (out.kill_valid === 1'b1)
      foreach (valid[t]) if (out.kill_mask[t]) valid[t] = 1'b0;

    // Events, reports in the drain window and translation faults
    if (out.ans_event_valid === 1'b1 && valid[out.ans_event.tag] && entry[out.ans_event.tag].mem_mode == MEM_FOF &&
        is_memory_class(entry[out.ans_event.tag].op_class) && out.ans_event.kind inside {ANS_TRAP, ANS_TRIM})
      fault_cg.sample(1'b0, ACCESS_FOF, 1'b1, out.ans_event.kind == ANS_TRIM);
    sample_drain(in);
    sample_faults(in);

    // Table, dispatch and the reserved slot
    dispatch = in.disp_valid === 1'b1 && out.disp_ready === 1'b1;
    count = 0;
    foreach (valid[t]) count += valid[t];
    table_cg.sample(count, dispatch, env.model.reserved_valid);
    if (dispatch) sample_dispatch(in.disp, out.disp_tag, accepted);
    if (in.disp_valid === 1'b1 && out.disp_ready === 1'b0 && avc_power_model::payload_known(in.disp))
      sample_waiting(in, out);

    // Settled answer to the query of the previous cycle, and the interrupt point
    if (last_live && last_in.flagq_valid === 1'b1) settled_cg.sample(out.flagq_settled === 1'b1);
    if (out.irq_accept_valid === 1'b1) interrupt_cg.sample(point_of(out.irq_accept));

    have_last = 1'b1;
    last_in = in;
    last_out = out;
  endfunction

  function void sample_retire(retire_t ret);
    dispatch_t d;
    if (!valid[ret.tag]) return;
    d = entry[ret.tag];
    valid[ret.tag] = 1'b0;
    retire_cg.sample(ret.outcome, d.op_class);
    if (is_memory_class(d.op_class) && ret.outcome != RET_INTERRUPTED)
      memory_cg.sample(access_of(d), ret.outcome != RET_COMPLETE);
  endfunction

  // Sources of the kill decided in the previous cycle
  function void sample_kill(avc_env env, avc_in_t in, avc_out_t out);
    bit trap = out.ans_event_valid === 1'b1 && out.ans_event.kind == ANS_TRAP;
    bit trim = out.ans_event_valid === 1'b1 && out.ans_event.kind == ANS_TRIM;
    bit flush = last_in.flush_valid === 1'b1;
    bit accept = last_out.irq_accept_valid === 1'b1;
    bit killed = out.kill_valid === 1'b1 && out.kill_mask != '0;

    if (killed) begin
      if (accept) kill_cg.sample(flush ? KILL_INTERRUPT_FLUSH : KILL_INTERRUPT);
      else if (trap) kill_cg.sample(flush ? KILL_TRAP_FLUSH : KILL_TRAP);
      else if (trim) kill_cg.sample(flush ? KILL_TRIM_FLUSH : KILL_TRIM);
      else if (flush) kill_cg.sample(KILL_FLUSH);
      if (cycle - 1 <= window_end) kill_cg.sample(KILL_IN_OPEN_WINDOW);
    end
    // No trap or trim is decided in the hold and accept cycles, so an accept never shares a cycle
    // with a decision. A request pending in the decision cycle stands for the pair.
    if ((trap || trim) && last_in.irq_pending === 1'b1) kill_cg.sample(KILL_INTERRUPT_TRAP);
    if (env.model.suppressed_events > suppressed_seen) kill_cg.sample(KILL_FLUSH_SUPPRESSES_EVENT);
    suppressed_seen = env.model.suppressed_events;

    // Dispatch of the previous cycle inside the killed suffix
    if (killed && last_in.disp_valid === 1'b1 && last_out.disp_ready === 1'b1 && out.kill_mask[last_out.disp_tag]) begin
      if (trap) dispatch_kill_cg.sample(KILL_TRAP);
      if (trim) dispatch_kill_cg.sample(KILL_TRIM);
      if (flush) dispatch_kill_cg.sample(KILL_FLUSH);
    end

    // The broadcast opens the window, or opens it again
    if (out.kill_valid === 1'b1) begin
      if (cycle > window_end) window_tags = '0;
      window_tags |= out.kill_mask;
      window_end = cycle + KILL_DRAIN - 1;
    end
  endfunction

  function void sample_drain(avc_in_t in);
    if (cycle > window_end) return;
    for (int fu = 0; fu < NUM_FUS; fu++) begin
      if (in.cpl_valid[fu] === 1'b1 && window_tags[in.cpl[fu].tag]) drain_cg.sample(REPORT_COMPLETION);
      if (in.wr_req_valid[fu] === 1'b1 && window_tags[in.wr_req[fu].tag]) drain_cg.sample(REPORT_REQUEST);
    end
    for (int p = 0; p < XLATE_PORTS; p++)
      if (in.xlate_valid[p] === 1'b1 && window_tags[in.xlate[p].tag]) drain_cg.sample(REPORT_TRANSLATION);
  endfunction

  // A fault below one recorded in an earlier cycle
  function void sample_faults(avc_in_t in);
    int lowest[NUM_ENTRIES];
    lowest = lowest_fault;
    for (int p = 0; p < XLATE_PORTS; p++) begin
      vcu_tag_t tag = in.xlate[p].tag;
      int elem = int'(in.xlate[p].lo);
      if (in.xlate_valid[p] !== 1'b1 || in.xlate[p].fault !== 1'b1 || !valid[tag]) continue;
      if (lowest_fault[tag] >= 0 && elem < lowest_fault[tag]) fault_cg.sample(1'b1, access_of(entry[tag]), 1'b0, 1'b0);
      if (lowest[tag] < 0 || elem < lowest[tag]) lowest[tag] = elem;
    end
    lowest_fault = lowest;
  endfunction

  function void sample_dispatch(dispatch_t d, vcu_tag_t tag, avc_instr accepted);
    bit resumed = 1'b0;
    pending = 1'b1;
    pending_tag = tag;
    pending_disp = d;
    if (d.vstart == '0 || int'(d.vstart) < int'(d.vl)) return;
    if (accepted != null && accepted.refetched_from != null)
      resumed = accepted.refetched_from.event_cycle >= 0 && accepted.refetched_from.answer.kind == ANS_TRAP &&
          !accepted.refetched_from.squashed;
    vstart_cg.sample(d.op_class, int'(d.vstart) > int'(d.vl), resumed);
  endfunction

  // Handshake phase of every clock a waiting dispatch needs
  function void sample_waiting(avc_in_t in, avc_out_t out);
    logic [CHANNELS-1:0] needed = avc_power_model::clocks_of(in.disp);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (!needed[ch]) continue;
      if (ch < NUM_FUS) handshake_cg.sample(phase_of(out.fu_ce_req[ch], in.fu_ce_ack[ch]), 1'b0);
      else handshake_cg.sample(phase_of(out.lane_ce_req[ch-NUM_FUS], in.lane_ce_ack[ch-NUM_FUS]), 1'b1);
    end
  endfunction
endclass
