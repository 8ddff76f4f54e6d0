// Reference model with faults, events, kills and the reserved slot

// Trap or trim event as seen on the port
class avc_event_rec;
  int cycle;
  answer_t answer;
  avc_instr instr;
  int trigger;
  int latency;
endclass

// Kill broadcast as seen on the port
class avc_kill_rec;
  int cycle;
  logic [NUM_ENTRIES-1:0] mask;
  bit by_trap;
  bit by_flush;
  bit by_irq;
  avc_instr instrs[$];
endclass

// Interrupt point cases, in the order of the point table
typedef enum int {
  IRQ_STOP,
  IRQ_AFTER,
  IRQ_HEAD,
  IRQ_IDLE
} avc_irq_case_e;

// One interrupt request from its start to its accept or cancellation
class avc_irq_rec;
  int rise = NEVER;
  int start;
  int accept = -1;
  int cancel = -1;
  avc_irq_case_e point_case;
  avc_entry point;
  avc_instr instr;
  int stop;
  int kill_seq;
  irq_accept_t expected;
  irq_accept_t seen;
  logic [NUM_ENTRIES-1:0] kill_mask;
  bit plain;
  bit merged_flush;
  int latency = -1;
  int waited_stopped;
  int waited_event;
  int waited_progress;
  bit retired_before;
  bit superseded;
  int suppressed_at = -1;
  int after_accept = NEVER;
  bit unsure;

  // First cycle from the rise with the oldest entry resolved and not a memory entry, or the table empty with no
  // dispatch, or the start when that came first
  int behind = NEVER;
  avc_instr survivors[$];

  function string describe();
    return $sformatf("request started %0d, %s%s", start, point_case.name(),
                     point != null ? $sformatf(" at %s, stop %0d", point.name(), stop) : "");
  endfunction

  function string wait_text();
    return $sformatf("raised in %0d, %0d cycles after the last accept, waited %0d cycles on a stopped entry, %0d on an event and %0d for progress, accepted in %0d",
                     rise, after_accept, waited_stopped, waited_event, waited_progress, accept);
  endfunction
endclass

class avc_trap_entry extends avc_entry;
  // Lowest fault and the report cycle that settled it
  bit fault_valid;
  int fault_elem;
  logic [CAUSE_W-1:0] fault_cause;
  logic [TVAL_W-1:0] fault_tval;
  int settle_cycle = NEVER;
  bit elem_fault[MAX_ELEMS];

  // Decision: X is the decision cycle, the event is on the port in X + 1
  bit decided;
  answer_kind_e kind;
  int decide_cycle = NEVER;
  int event_cycle = NEVER;
  int stop;
  int trigger = -NEVER;
  logic [MAX_GROUPS-1:0] owed;
  bit late_event;

  // From this cycle a request at or above the stop, or a translation report, is a testbench error
  int quiet_from = NEVER;

  // Reserved slot, from the model's view of head, resolution and decision
  int head_since;
  int reserved_cycle = NEVER;

  // Per-group completion
  logic [FFLAGS_W-1:0] group_fflags[MAX_GROUPS];
  logic group_vxsat[MAX_GROUPS];
  int cpl_cycle[MAX_GROUPS];
  int grant_cycle[MAX_GROUPS];

  // Last release update on o_rel
  int rel_cycle = -NEVER;

  function new(dispatch_t d, vcu_tag_t tag, int seq, int cycle);
    super.new(d, tag, seq, cycle);
    stop = evl;
    owed = groups;
    head_since = cycle;
    foreach (cpl_cycle[k]) begin
      cpl_cycle[k] = -NEVER;
      grant_cycle[k] = NEVER;
      group_fflags[k] = '0;
      group_vxsat[k] = 1'b0;
    end
  endfunction

  function int first_elem(int k);
    return (k / nf) * elems;
  endfunction

  // Tracked groups whose first element is below the limit
  function logic [MAX_GROUPS-1:0] below(int limit);
    logic [MAX_GROUPS-1:0] mask = '0;
    for (int k = 0; k < MAX_GROUPS; k++) if (groups[k] && first_elem(k) < limit) mask[k] = 1'b1;
    return mask;
  endfunction

  function bit owed_done();
    return (done & owed) == owed;
  endfunction

  function int owed_last_cpl();
    int last = disp_cycle;
    for (int k = 0; k < MAX_GROUPS; k++) if (owed[k]) last = max2(last, cpl_cycle[k]);
    return last;
  endfunction

  function bit owes();
    return !owed_done() || (is_store && rel_limit < stop && stop > vstart);
  endfunction

  function string fault_text();
    if (!fault_valid) return "no fault";
    return $sformatf("fault at %0d cause %0d settled %0d%s", fault_elem, fault_cause,
                     settle_cycle == NEVER ? -1 : settle_cycle,
                     decided ? $sformatf(" decided %0d %s stop %0d owed %b", decide_cycle, kind.name(),
                                         stop, owed) : "");
  endfunction
endclass

// Clock-enable handshakes and the clocks a dispatch waits for
class avc_power_model;
  localparam int CHANNELS = NUM_FUS + NUM_LANES;
  localparam int CE_HOLD_OFF = 16;

  avc_ref_model model;
  avc_scoreboard sb;

  // Pins of the previous cycle
  bit have_prev;
  logic [CHANNELS-1:0] prev_req;
  logic [CHANNELS-1:0] prev_ack;

  // Last cycle with a need. The narrow reading counts entries, a dispatch that waits for
  // its clocks and wake hints for 16 cycles; it bounds the fall. The wide reading adds
  // every presented dispatch, kept like a hint, and one more hint cycle; it bounds the rise
  // and the hold.
  int last_need[CHANNELS];
  int last_loose[CHANNELS];
  int hint_until[CHANNELS];
  int loose_until[CHANNELS];
  int hint_cycle[CHANNELS];
  string need_source[CHANNELS];

  // Acknowledge not seen low since the last reset
  bit after_reset[CHANNELS];
  bit hold_reported[CHANNELS];

  // Counts for the tests
  int rises[CHANNELS];
  int falls[CHANNELS];
  int last_rise[CHANNELS];
  int last_fall[CHANNELS];
  int running_cycles[CHANNELS];
  int clock_waits;
  int hints;
  int illegal_acks;

  function new(avc_ref_model model);
    this.model = model;
    sb = model.sb;
    foreach (last_rise[ch]) begin
      last_rise[ch] = -NEVER;
      last_fall[ch] = -NEVER;
    end
    forget_needs();
  endfunction

  function void forget_needs();
    foreach (last_need[ch]) begin
      last_need[ch] = -NEVER;
      last_loose[ch] = -NEVER;
      hint_until[ch] = -NEVER;
      loose_until[ch] = -NEVER;
      hint_cycle[ch] = -NEVER;
      need_source[ch] = "";
      hold_reported[ch] = 1'b0;
    end
  endfunction

  static function string channel_name(int channel);
    op_class_e op_class;
    if (channel >= NUM_FUS) return $sformatf("o_lane_ce_req[%0d]", channel - NUM_FUS);
    op_class = op_class_e'(channel);
    return $sformatf("o_fu_ce_req[%0d] (%s)", channel, op_class.name());
  endfunction

  static function string cycle_text(int cycle);
    return cycle == -NEVER ? "none since reset" : $sformatf("%0d", cycle);
  endfunction

  // Lanes of the destination, the widest source and the index at evl
  static function logic [NUM_LANES-1:0] lanes_of(dispatch_t d);
    logic [NUM_LANES-1:0] lanes;
    int widest;
    int bits;
    int count;
    widest = max2(max2(int'(d.eew), int'(d.src_eew)), int'(d.idx_eew));
    bits = int'(d.evl) * (8 << widest);
    count = min2(NUM_LANES, (bits + LANE_BITS - 1) / LANE_BITS);
    lanes = '0;
    for (int l = 0; l < count; l++) lanes[l] = 1'b1;
    if (d.op_class == FU_PERM) lanes = '1;
    if (d.group_mode == GRP_SCALAR) lanes[0] = 1'b1;
    return lanes;
  endfunction

  static function logic [CHANNELS-1:0] channels_of(op_class_e op_class, logic [NUM_LANES-1:0] lanes);
    logic [CHANNELS-1:0] mask;
    mask = '0;
    if (int'(op_class) < NUM_FUS) mask[int'(op_class)] = 1'b1;
    mask[CHANNELS-1:NUM_FUS] = lanes;
    return mask;
  endfunction

  static function logic [CHANNELS-1:0] clocks_of(dispatch_t d);
    return channels_of(d.op_class, lanes_of(d));
  endfunction

  // Only payloads that name an FU and a group mode have clocks
  static function bit payload_known(dispatch_t d);
    if ($isunknown({d.op_class, d.eew, d.src_eew, d.idx_eew, d.evl, d.group_mode})) return 1'b0;
    return int'(d.op_class) < NUM_FUS && d.group_mode != 2'd3;
  endfunction

  static function logic [CHANNELS-1:0] running(avc_in_t in, avc_out_t out);
    logic [CHANNELS-1:0] req;
    logic [CHANNELS-1:0] ack;
    logic [CHANNELS-1:0] both;
    req = {out.lane_ce_req, out.fu_ce_req};
    ack = {in.lane_ce_ack, in.fu_ce_ack};
    for (int ch = 0; ch < CHANNELS; ch++) both[ch] = req[ch] === 1'b1 && ack[ch] === 1'b1;
    return both;
  endfunction

  function bit clocks_ready(avc_in_t in, avc_out_t out);
    return (clocks_of(in.disp) & ~running(in, out)) == '0;
  endfunction

  function string clock_text(avc_in_t in, avc_out_t out);
    return $sformatf("clocks needed %b running %b (lanes, FUs)", clocks_of(in.disp), running(in, out));
  endfunction

  // Reset cycle: requests are low and every need is forgotten
  function void reset_cycle(int cycle, avc_in_t in, avc_out_t out);
    prev_req = {out.lane_ce_req, out.fu_ce_req};
    prev_ack = {in.lane_ce_ack, in.fu_ce_ack};
    have_prev = 1'b1;
    forget_needs();
    for (int ch = 0; ch < CHANNELS; ch++) after_reset[ch] = prev_ack[ch] !== 1'b0;
  endfunction

  // Handshake rules, rise and fall against the needs so far, then this cycle's needs
  function void step(int cycle, avc_in_t in, avc_out_t out, avc_entry entries[$]);
    logic [CHANNELS-1:0] req;
    logic [CHANNELS-1:0] ack;
    logic [CHANNELS-1:0] run;
    logic [CHANNELS-1:0] strict;
    logic [CHANNELS-1:0] loose;
    logic [CHANNELS-1:0] clocks;
    req = {out.lane_ce_req, out.fu_ce_req};
    ack = {in.lane_ce_ack, in.fu_ce_ack};
    run = running(in, out);
    if ($isunknown(req)) sb.fail($sformatf("clock-enable requests %b (lanes, FUs)", req));
    if (have_prev) check_channels(cycle, req, ack);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (run[ch]) running_cycles[ch]++;
      if (ack[ch] === 1'b0) after_reset[ch] = 1'b0;
    end

    // Needs of this cycle
    strict = '0;
    foreach (entries[i]) strict |= clocks_of(entries[i].disp);
    for (int ch = 0; ch < CHANNELS; ch++) if (strict[ch]) need_source[ch] = "an entry";
    loose = strict;
    if (in.disp_valid === 1'b1 && payload_known(in.disp)) begin
      clocks = clocks_of(in.disp);
      loose |= clocks;
      if ((clocks & ~run) != '0) begin
        for (int ch = 0; ch < CHANNELS; ch++)
          if (clocks[ch] && !strict[ch]) need_source[ch] = "a dispatch waiting for its clocks";
        strict |= clocks;
      end
      for (int ch = 0; ch < CHANNELS; ch++)
        if (clocks[ch]) loose_until[ch] = max2(loose_until[ch], cycle + CE_HOLD_OFF);
    end
    if (in.wake_valid === 1'b1) begin
      hints++;
      clocks = channels_of(in.wake.op_class, in.wake.lanes);
      for (int ch = 0; ch < CHANNELS; ch++)
        if (clocks[ch]) begin
          hint_until[ch] = max2(hint_until[ch], cycle + CE_HOLD_OFF - 1);
          loose_until[ch] = max2(loose_until[ch], cycle + CE_HOLD_OFF);
          hint_cycle[ch] = cycle;
        end
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (!strict[ch] && hint_until[ch] >= cycle)
        need_source[ch] = $sformatf("the wake hint of cycle %0d", hint_cycle[ch]);
      if (strict[ch] || hint_until[ch] >= cycle) last_need[ch] = cycle;
      if (loose[ch] || loose_until[ch] >= cycle || last_need[ch] == cycle) last_loose[ch] = cycle;
    end
    prev_req = req;
    prev_ack = ack;
    have_prev = 1'b1;
  endfunction

  function void check_channels(int cycle, logic [CHANNELS-1:0] req, logic [CHANNELS-1:0] ack);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      string name = channel_name(ch);

      // Acknowledge moves only after its request has moved
      if (ack[ch] !== prev_ack[ch]) begin
        if (ack[ch] === 1'b1 && prev_req[ch] !== 1'b1) begin
          illegal_acks++;
          model.illegal(ERR_CE_HANDSHAKE, cycle, {name, ": acknowledge rose while the request was low"});
        end else if (ack[ch] === 1'b0 && prev_req[ch] !== 1'b0) begin
          illegal_acks++;
          model.illegal(ERR_CE_HANDSHAKE, cycle, {name, ": acknowledge fell while the request was high"});
        end
      end

      // Request rules
      if (prev_req[ch] === 1'b0 && req[ch] === 1'b1) begin
        rises[ch]++;
        last_rise[ch] = cycle;
        if (prev_ack[ch] !== 1'b0)
          sb.fail({name, after_reset[ch] ? " rose after reset before its acknowledge fell" :
                   " rose while its acknowledge was high"});
        else if (last_loose[ch] < cycle - CE_HOLD_OFF)
          sb.fail($sformatf("%s rose with no need in the last %0d cycles (last need %s)", name, CE_HOLD_OFF,
                            cycle_text(last_loose[ch])));
      end else if (prev_req[ch] === 1'b1 && req[ch] === 1'b0) begin
        falls[ch]++;
        last_fall[ch] = cycle;
        hold_reported[ch] = 1'b0;
        if (prev_ack[ch] !== 1'b1)
          sb.fail({name, " fell while its acknowledge was low"});
        else if (last_need[ch] >= cycle - CE_HOLD_OFF)
          sb.fail($sformatf("%s fell %0d cycles after its last need in %0d (%s), hold-off %0d", name,
                            cycle - last_need[ch], last_need[ch], need_source[ch], CE_HOLD_OFF));
      end else if (req[ch] === 1'b0) begin
        if (prev_ack[ch] === 1'b0 && last_need[ch] == cycle - 1)
          sb.fail($sformatf("%s still low in the cycle after a need", name));
      end else if (prev_ack[ch] === 1'b1 && last_loose[ch] < cycle - CE_HOLD_OFF && !hold_reported[ch]) begin
        hold_reported[ch] = 1'b1;
        sb.fail($sformatf("%s still high with no need in the last %0d cycles (last need %s)", name,
                          CE_HOLD_OFF, cycle_text(last_loose[ch])));
      end
    end
  endfunction

  function string summary();
    string text = "";
    for (int ch = 0; ch < CHANNELS; ch++)
      text = {text, $sformatf(" %0d/%0d", rises[ch], running_cycles[ch])};
    return $sformatf("clock-enable rises/running cycles (FUs, lanes)%s, dispatch clock waits %0d, hints %0d, illegal acknowledges %0d",
                     text, clock_waits, hints, illegal_acks);
  endfunction
endclass

class avc_trap_model extends avc_ref_model;
  avc_event_rec events[$];
  avc_kill_rec kills[$];
  int drain_end = -1;
  int max_trap_latency;
  int last_decided_retire = -NEVER;
  bit reserved_valid;
  vcu_tag_t reserved_tag;

  // Counts for the tests
  int trap_count;
  int trim_count;
  int flush_kill_count;
  int trap_kill_count;
  int merged_kill_count;
  int empty_trap_pulses;
  int empty_trap_quiet;
  int suppressed_events;
  int dispatch_killed;
  int reserved_count;
  int window_drops;
  int stop_withdraw_cycles;
  int horizon_pullbacks;

  // Decision of the cycle being checked
  avc_trap_entry event_entry;
  bit flush_ok;
  scalar_tag_t flush_tag;

  // Clock-enable requests and the dispatch clock condition
  avc_power_model power;

  // Interrupt requests: the one under way, the one accepted in the cycle being checked, the hold and
  // accept cycles seen so far, and the level that waits for an accept
  bit irq_armed;
  avc_irq_rec irq_live;
  avc_irq_rec irq_accepting;
  avc_irq_rec irqs[$];
  bit irq_hold[int];
  int irq_wait_since;
  bit irq_wait_plain;
  int irq_wait_stopped;
  int irq_wait_event;
  int irq_wait_progress;
  int irq_wait_behind;
  int irq_last_accept;
  int irq_last_point;
  bit irq_retired_since;
  bit irq_no_release[int];

  // A start in a cycle whose decision a same-cycle flush may have hidden, and the request that the other
  // reading would start, with its own release holds
  avc_irq_rec irq_alt;
  bit irq_alt_no_release[int];

  // Interrupt counts for the tests
  int irq_case_count[4];
  int irq_cancels;
  int irq_progress_waits;
  int irq_after_head;
  int irq_flushed_heads;
  int irq_suppressed_supersedes;
  int irq_hidden_waits;
  int irq_unsure_starts;
  int irq_hidden_starts;
  bit suppressed_now;
  int suppressed_due;
  int irq_kill_count;
  int irq_merged_flushes;
  int irq_horizon_drops;
  int irq_wait_cycles;
  int irq_max_latency = -1;
  int irq_max_plain_latency = -1;

  // Work that was due in hold and accept cycles, so that the checks there are seen to bite
  int irq_held_requests;
  int irq_held_dispatches;
  int irq_held_retires;
  int irq_held_decisions;
  int irq_held_releases;
  int irq_reserved_waits;
  bit irq_dropped_valid;
  scalar_tag_t irq_dropped_horizon;
  int irq_covered_dispatches;

  function new(avc_scoreboard sb);
    super.new(sb);
    power = new(this);
    clear_trap_state();
  endfunction

  function avc_trap_entry at(int index);
    avc_trap_entry e;
    void'($cast(e, table_q[index]));
    return e;
  endfunction

  // Kills leave gaps in the sequence numbers, so positions are searched
  function int index_of(avc_entry e);
    foreach (table_q[i]) if (table_q[i] == e) return i;
    return table_q.size();
  endfunction

  function avc_trap_entry entry_of(int tag);
    avc_trap_entry e;
    if (by_tag[tag] == null) return null;
    void'($cast(e, by_tag[tag]));
    return e;
  endfunction

  function void clear_trap_state();
    drain_end = -1;
    last_decided_retire = -NEVER;
    reserved_valid = 1'b0;
    event_entry = null;
    flush_ok = 1'b0;
    irq_armed = 1'b1;
    irq_live = null;
    irq_accepting = null;
    irq_alt = null;
    irq_hold.delete();
    irq_no_release.delete();
    irq_alt_no_release.delete();
    irq_wait_since = NEVER;
    irq_last_accept = -NEVER;
    irq_last_point = -NEVER;

    // Reset counts as a retirement, so the first request after it has progress
    irq_retired_since = 1'b1;
  endfunction

  function bit in_window(int cycle);
    return cycle <= drain_end;
  endfunction

  // Each cycle is checked when the next one is seen, because a retirement, a decision and a
  // kill of cycle X are on the port in X + 1
  function void step(int cycle, avc_in_t in, avc_out_t out, avc_instr presented);
    if (held) begin
      step_cycle(held_cycle, held_in, held_out, out, held_presented, in.rst_n !== 1'b1);
      held = 1'b0;
    end
    if (in.rst_n !== 1'b1) begin
      sb.cycle = cycle;
      check_reset(cycle, out);
      power.reset_cycle(cycle, in, out);
      clear_trap_state();
      return;
    end
    held = 1'b1;
    held_cycle = cycle;
    held_in = in;
    held_out = out;
    held_presented = presented;
  endfunction

  function void flush();
    avc_out_t quiet;
    if (!held) return;
    quiet = held_out;
    quiet.ret_valid = 1'b0;
    quiet.ans_event_valid = 1'b0;
    quiet.kill_valid = 1'b0;
    step_cycle(held_cycle, held_in, held_out, quiet, held_presented, 1'b0);
    held = 1'b0;
  endfunction

  function void step_cycle(int cycle, avc_in_t in, avc_out_t out, avc_out_t next, avc_instr presented,
                           bit cut);
    sb.cycle = cycle;
    if (!cut) irq_settle_unsure(cycle, in, out, next);
    if (!cut) irq_resolve_suppressed(cycle, next);
    check_outputs(cycle, out);
    check_irq_accept(cycle, out);
    check_settled(cycle, out);
    expect_settled(cycle, in, out);
    check_chain(cycle, out);
    if (!cut) check_ready(cycle, in, out, next);
    power.step(cycle, in, out, table_q);
    check_grants(cycle, in, out);
    check_answers(cycle, out);
    check_release(cycle, out);
    event_entry = null;
    flush_ok = 1'b0;
    suppressed_now = 1'b0;
    apply_xlate(cycle, in);
    if (!cut) begin
      decide(cycle, in, out, next);
      irq_request(cycle, in, out, next);
      check_retire(cycle, next);
    end
    apply_completions(cycle, in);
    apply_dispatch(cycle, in, out, presented, cut);
    apply_resolution(cycle, in);
    if (!cut) apply_kill(cycle, next);
    track_release_ready(cycle);
    track_reserved(cycle);
    irq_track(cycle, in, cut);
  endfunction

  // Error status
  function void check_outputs(int cycle, avc_out_t out);
    logic [ERR_W-1:0] allowed;
    allowed = expect_err_bits & err_predicted;
    if ((out.err_status & ~allowed) !== '0)
      sb.fail($sformatf("o_err_status %b, expected %b", out.err_status, allowed));
    for (int b = 0; b < ERR_W; b++)
      if (err_predicted[b] && cycle > err_cycle[b] + 3 && out.err_status[b] !== 1'b1)
        sb.fail($sformatf("o_err_status bit %0d not set after the illegal input in cycle %0d", b,
                          err_cycle[b]));
  endfunction

  // Ready when a slot is free or the retiring entry frees one, no drain window is open and
  // the clocks of the presented payload run, whether or not it is valid
  function void check_ready(int cycle, avc_in_t in, avc_out_t out, avc_out_t next);
    bit room;
    bit clocks;
    bit expected;
    room = !in_window(cycle) && !irq_held(cycle) && (table_q.size() < NUM_ENTRIES || next.ret_valid === 1'b1);
    clocks = power.clocks_ready(in, out);
    expected = room && clocks;
    if (table_q.size() == NUM_ENTRIES) begin
      full_cycles++;
      if (in.disp_valid === 1'b1 && out.disp_ready === 1'b1) dispatch_on_retire++;
    end
    if (in.disp_valid === 1'b1 && room && !clocks) power.clock_waits++;
    if (in.disp_valid === 1'b1 && irq_held(cycle) && !in_window(cycle)) irq_held_dispatches++;

    // A junk payload that names no FU has no clocks to compare
    if (room && !avc_power_model::payload_known(in.disp)) begin
      if (out.disp_ready === 1'bx || out.disp_ready === 1'bz) sb.fail("o_disp_ready unknown");
    end else if (out.disp_ready !== expected) begin
      sb.fail($sformatf("o_disp_ready %b with %0d entries, record next cycle %b, drain window to %0d%s, %s %s",
                        out.disp_ready, table_q.size(), next.ret_valid, drain_end,
                        irq_held(cycle) ? ", interrupt hold or accept cycle" : "",
                        in.disp_valid === 1'b1 ? "presented" : "idle payload", power.clock_text(in, out)));
    end
    if (in.disp_valid === 1'b1 && out.disp_ready === 1'b1 && out.disp_tag !== vcu_tag_t'(next_tag))
      sb.fail($sformatf("o_disp_tag %0d, expected %0d", out.disp_tag, next_tag));
  endfunction

  // Oldest decided entry, not retired, that is older than e
  function avc_trap_entry decided_older(avc_trap_entry e);
    for (int i = 0; i < table_q.size() && table_q[i] != e; i++) begin
      avc_trap_entry d = at(i);
      if (d.decided) return d;
    end
    return null;
  endfunction

  function void check_grants(int cycle, avc_in_t in, avc_out_t out);
    bit held = irq_held(cycle);
    for (int fu = 0; fu < NUM_FUS; fu++) begin
      write_req_t req = in.wr_req[fu];
      avc_trap_entry e;
      avc_trap_entry blocker;
      int group;
      int field;
      int k;
      bit legal;
      bit stopped;
      bit decided_now;
      int must;
      int older;
      int limit;
      string what;
      if (in.wr_req_valid[fu] !== 1'b1) begin
        if (out.wr_grant[fu] !== 1'b0) sb.fail($sformatf("o_wr_grant[%0d] high without a request", fu));
        continue;
      end
      e = entry_of(int'(req.tag));
      group = int'(req.group);
      field = int'(req.field);
      what = $sformatf("FU %0d request tag %0d group %0d field %0d", fu, req.tag, group, field);
      if (e == null) begin
        if (in_window(cycle)) window_drops++;
        else illegal(ERR_REPORT_FREE, cycle, {what, " for a free entry"});
        sb.check(out.wr_grant[fu] === 1'b0, {what, ": granted for a free entry"});
        continue;
      end
      if (!e.owns(group, field)) begin
        illegal(ERR_GROUP_RANGE, cycle, {what, " outside ", e.name()});
        sb.check(out.wr_grant[fu] === 1'b0, {what, ": granted outside its entry"});
        continue;
      end
      if (int'(e.disp.op_class) != fu) sb.fail({what, ": testbench used the wrong FU for ", e.name()});
      k = group * e.nf + field;

      // A request for a completed group is a protocol error; it is refused once the entry owes nothing, and
      // otherwise the usual rules apply
      if (e.done[k]) begin
        illegal(ERR_WRITE_DONE, cycle, $sformatf("%s for a completed group of %s", what, e.name()));
        sb.check(out.wr_grant[fu] === 1'b0 || !e.owed_done(),
                 $sformatf("%s: granted for a completed group of %s, which has completed every group it owes",
                           what, e.name()));
        continue;
      end
      if (e.granted[k]) sb.fail({what, ": testbench requested a granted group again"});

      // Stop point from the event cycle on
      decided_now = e.decided && e.event_cycle <= cycle;
      stopped = decided_now && group * e.elems >= e.stop;
      if (stopped) begin
        stop_withdraw_cycles++;
        if (cycle >= e.quiet_from)
          sb.fail($sformatf("%s: testbench kept a request at or above the stop %0d after the %s", what, e.stop,
                            e.kind == ANS_INTR ? "accept" : "event"));
      end

      if (e.is_store) begin
        legal = !stopped && !e.owed_done();
        must = stopped ? NEVER : irq_due(e.disp_cycle, 1);

        // Younger stores wait while a decided entry holds the reserved slot
        blocker = decided_older(e);
        if (blocker != null) begin
          must = NEVER;
          if (blocker.reserved_cycle != NEVER && cycle > blocker.reserved_cycle && out.wr_grant[fu] === 1'b1)
            sb.fail($sformatf("%s: store write granted to the table entry %s while %s holds the reserved slot",
                              what, e.name(), blocker.name()));
        end
      end else begin
        older = older_mem_clear_cycle(index_of(e));
        legal = e.resolved_cycle <= cycle && older < cycle && !stopped && !e.owed_done();
        must = max2(irq_due(e.resolved_cycle - 1, 1), older == -NEVER ? -NEVER : irq_due(older, 2));
        if (older == NEVER) must = NEVER;
        must = max2(must, irq_due(last_decided_retire, 2));
        if (e.is_load) begin
          int reached = e.frontier_cycle[group];
          if (decided_now && !stopped && e.group_threshold(group) > e.stop) begin
            // The partial group below the stop needs only the elements under f
            must = max2(must, irq_due(e.event_cycle, 2));
          end else begin
            legal = legal && reached < cycle;
            must = reached == NEVER ? NEVER : max2(must, irq_due(reached, 3));
          end
        end

        // An interrupted entry holds back younger writes from the reserved slot, though it may have cleared
        blocker = decided_older(e);
        if (blocker != null && blocker.kind == ANS_INTR) begin
          if (index_of(blocker) == 0) must = NEVER;
          if (blocker.reserved_cycle != NEVER && cycle > blocker.reserved_cycle) begin
            if (legal) irq_reserved_waits++;
            legal = 1'b0;
          end
        end
        if (stopped) must = NEVER;
      end

      // Nothing is granted in a hold or accept cycle
      if (held) begin
        if (legal) irq_held_requests++;
        must = NEVER;
        if (out.wr_grant[fu] === 1'b1)
          sb.fail($sformatf("%s granted for %s in an interrupt hold or accept cycle (%s)", what, e.name(),
                            irq_live != null ? irq_live.describe() : "no request"));
      end

      if (out.wr_grant[fu] === 1'b1) begin
        sb.grants++;
        if (!legal)
          sb.fail($sformatf("%s granted for %s: resolved from %0d, older memory cleared %0d, frontier %0d, %s",
                            what, e.name(), e.resolved_cycle, older_mem_clear_cycle(index_of(e)),
                            e.frontier, e.fault_text()));
        limit = decided_now ? e.stop : e.evl;
        if (out.wr_elem_limit[fu] !== VL_W'(limit))
          sb.fail($sformatf("%s: o_wr_elem_limit %0d, expected %0d for %s", what,
                            out.wr_elem_limit[fu], limit, e.name()));
        e.granted[k] = 1'b1;
        e.grant_cycle[k] = cycle;
      end else if (out.wr_grant[fu] === 1'b0) begin
        if (cycle >= must)
          sb.fail($sformatf("%s not granted for %s, due by cycle %0d, %s", what, e.name(), must,
                            e.fault_text()));
      end else begin
        sb.fail($sformatf("o_wr_grant[%0d] is %b", fu, out.wr_grant[fu]));
      end
    end
  endfunction

  // Cannot-trap horizon: in order, exactly once, never past an event of this cycle
  function void check_answers(int cycle, avc_out_t out);
    avc_trap_entry first;
    if (out.ans_valid === 1'b1) begin
      int last = -1;
      int previous = last_ans_cycle;
      for (int i = 0; i < table_q.size(); i++)
        if (!table_q[i].answered && table_q[i].disp.stag == out.ans_stag) last = i;
      if (last < 0) begin
        sb.fail($sformatf("o_ans_stag %0d names no unanswered entry", out.ans_stag));
      end else begin
        for (int i = 0; i <= last; i++) begin
          avc_trap_entry e = at(i);
          if (e.answered) begin
            if (e.event_cycle == cycle)
              sb.fail($sformatf("horizon %0d passes %s in the cycle of its event", out.ans_stag, e.name()));
            continue;
          end
          if (e.disp_cycle >= cycle) sb.fail({"answer in the dispatch cycle of ", e.name()});
          if (e.is_mem && e.cleared_cycle >= cycle)
            sb.fail($sformatf("cannot-trap answer before the memory entry cleared: %s, %s", e.name(),
                              e.fault_text()));
          if (e.is_mem)
            max_mem_answer_wait = max2(max_mem_answer_wait, cycle - max2(e.cleared_cycle, previous));
          previous = cycle;
          e.answered = 1'b1;
          e.ans_cycle = cycle;
          if (e.instr != null) e.instr.ans_cycle = cycle;
          sb.answers++;
        end
        last_ans_cycle = cycle;
      end
    end

    // An event comes with every older entry answered
    foreach (table_q[i]) begin
      avc_trap_entry e = at(i);
      if (e.event_cycle != cycle) continue;
      for (int j = 0; j < i; j++)
        if (!table_q[j].answered)
          sb.fail($sformatf("event for %s while the older %s is unanswered", e.name(), table_q[j].name()));
    end

    // Arithmetic within 2 cycles and cleared memory within 4, as before
    first = null;
    foreach (table_q[i])
      if (!table_q[i].answered) begin
        first = at(i);
        break;
      end
    if (first != null) begin
      int due;
      if (!first.is_mem) due = max2(first.disp_cycle, last_ans_cycle) + 2;
      else if (first.cleared_cycle == NEVER) due = NEVER;
      else due = max2(first.cleared_cycle, last_ans_cycle) + 4;
      if (cycle >= due && !first.late) begin
        first.late = 1'b1;
        sb.fail($sformatf("entry not answered by cycle %0d: %s, %s", due, first.name(), first.timeline()));
      end
    end
  endfunction

  // Store release: age order, growing limit, below the frontier and the stop
  function void check_release(int cycle, avc_out_t out);
    avc_trap_entry e;
    int limit;
    int index;
    if (out.rel_valid !== 1'b1) return;
    sb.releases++;
    e = entry_of(int'(out.rel.tag));
    limit = int'(out.rel.limit);
    if (e == null || !e.is_store) begin
      sb.fail($sformatf("o_rel for tag %0d, which holds no store", out.rel.tag));
      return;
    end
    index = index_of(e);
    if (irq_no_release.exists(cycle))
      sb.fail($sformatf("release of %s in the cycle after an interrupt start, hold or accept cycle, or a cycle in which a request could start",
                        e.name()));
    if (e.decided && e.kind == ANS_INTR && limit > e.stop)
      sb.fail($sformatf("release limit %0d past the interrupt stop %0d of %s", limit, e.stop, e.name()));
    begin
      avc_trap_entry blocker = decided_older(e);
      if (blocker != null && blocker.kind == ANS_INTR && blocker.reserved_cycle != NEVER &&
          cycle > blocker.reserved_cycle)
        sb.fail($sformatf("release of the table store %s while the interrupted %s holds the reserved slot",
                          e.name(), blocker.name()));
    end
    for (int i = 0; i < index; i++)
      if (table_q[i].is_store && table_q[i].rel_done_cycle == NEVER)
        sb.fail($sformatf("release of %s before the older store %s is released", e.name(),
                          table_q[i].name()));
    if (e.resolved_cycle > cycle) sb.fail({"release of an unresolved store ", e.name()});
    if (older_mem_clear_cycle(index) >= cycle)
      sb.fail({"release while an older memory entry has not cleared: ", e.name()});
    if (limit > e.frontier)
      sb.fail($sformatf("release limit %0d above the frontier %0d of %s", limit, e.frontier, e.name()));
    if (e.fault_valid && limit > e.fault_elem)
      sb.fail($sformatf("release limit %0d past the fault of %s, %s", limit, e.name(), e.fault_text()));
    if (limit > e.evl) sb.fail($sformatf("release limit %0d above evl of %s", limit, e.name()));
    if (!e.rel_any && limit <= e.vstart)
      sb.fail($sformatf("first release limit %0d not above vstart of %s", limit, e.name()));
    if (e.rel_any && limit < e.rel_limit)
      sb.fail($sformatf("release limit fell from %0d to %0d for %s", e.rel_limit, limit, e.name()));
    if (e.rel_ready_since != NEVER && cycle - e.rel_ready_since > max_release_wait) begin
      max_release_wait = cycle - e.rel_ready_since;
      release_wait_note = $sformatf("%s, %s, releasable from %0d", e.name(), e.timeline(),
                                    e.rel_ready_since);
    end
    e.rel_any = 1'b1;
    e.rel_limit = limit;
    e.rel_cycle = cycle;
    e.rel_ready_since = NEVER;
    if (limit >= e.stop && e.rel_done_cycle == NEVER) e.rel_done_cycle = cycle;
  endfunction

  function bit flush_kills(avc_entry e);
    return flush_ok && stag_older(flush_tag, e.disp.stag);
  endfunction

  // Trap or trim decided in this cycle, and the flush presented in it
  function void decide(int cycle, avc_in_t in, avc_out_t out, avc_out_t next);
    avc_trap_entry candidate = null;
    int trigger = -NEVER;

    // Flush legality: it names no resolved entry, else it is dropped whole
    if (in.flush_valid === 1'b1) begin
      string bad = "";
      flush_tag = in.flush_stag;
      foreach (table_q[i])
        if (stag_older(flush_tag, table_q[i].disp.stag) && table_q[i].resolved_cycle <= cycle)
          bad = table_q[i].name();
      if (in.disp_valid === 1'b1 && out.disp_ready === 1'b1 && horizon_valid &&
          stag_older(flush_tag, in.disp.stag) && stag_covered(in.disp.stag, horizon))
        bad = $sformatf("dispatch stag %0d", in.disp.stag);
      if (bad != "") illegal(ERR_FLUSH_RESOLVED, cycle, $sformatf("flush %0d names the resolved %s", flush_tag, bad));
      else flush_ok = 1'b1;
    end

    // Candidate: oldest unanswered entry, a memory entry whose fault settled before this cycle.
    // Reports of this cycle are applied already, so an older entry cleared now lets the
    // horizon pass it in the event cycle, while a fault settled now is decided next cycle.
    foreach (table_q[i]) begin
      avc_trap_entry e = at(i);
      if (e.is_mem) trigger = max2(trigger, e.cleared_cycle == NEVER ? -NEVER : e.cleared_cycle);
      if (e.answered || !e.is_mem) continue;
      if (e.cleared_cycle != NEVER) continue;
      if (e.fault_valid && e.settle_cycle < cycle) candidate = e;
      break;
    end
    if (candidate != null) candidate.trigger = max2(candidate.settle_cycle, trigger);
    if (candidate != null && irq_held(cycle)) irq_held_decisions++;

    if (next.ans_event_valid === 1'b1) begin
      answer_t ev = next.ans_event;
      avc_trap_entry e = entry_of(int'(ev.tag));
      answer_kind_e kind;
      string what = $sformatf("event %s tag %0d stag %0d cause %0d tval %h vstart %0d vl %0d",
                              ev.kind.name(), ev.tag, ev.stag, ev.cause, ev.tval, ev.vstart, ev.vl);
      if (irq_live != null && cycle == irq_live.start + 3)
        sb.fail($sformatf("%s decided in an interrupt accept cycle (%s)", what, irq_live.describe()));
      if (e == null) begin
        sb.fail({what, " for a free tag"});
        return;
      end
      if (e != candidate) begin
        sb.fail($sformatf("%s for %s (%s), expected %s", what, e.name(), e.fault_text(),
                          candidate == null ? "no event" : candidate.name()));
        return;
      end
      if (flush_kills(e)) begin
        sb.fail($sformatf("%s sent although the flush %0d in its decision cycle removes it", what, flush_tag));
        return;
      end

      // Fields from the lowest fault
      kind = (e.disp.mem_mode == MEM_FOF && is_memory_class(e.disp.op_class) && e.fault_elem > 0) ?
          ANS_TRIM : ANS_TRAP;
      if (ev.kind !== kind) sb.fail($sformatf("%s: expected %s for %s", what, kind.name(), e.fault_text()));
      if (ev.stag !== e.disp.stag) sb.fail($sformatf("%s: expected stag %0d", what, e.disp.stag));
      if (kind == ANS_TRAP) begin
        if (ev.cause !== e.fault_cause || ev.tval !== e.fault_tval || ev.vstart !== VSTART_W'(e.fault_elem) ||
            ev.vl !== e.disp.vl)
          sb.fail($sformatf("%s: expected cause %0d tval %h vstart %0d vl %0d", what, e.fault_cause,
                            e.fault_tval, e.fault_elem, e.disp.vl));
      end else begin
        if (ev.cause !== '0 || ev.tval !== '0 || ev.vstart !== '0 || ev.vl !== VL_W'(e.fault_elem))
          sb.fail($sformatf("%s: expected cause 0 tval 0 vstart 0 vl %0d", what, e.fault_elem));
      end
      e.kind = kind;
      event_entry = e;
    end else if (next.ans_event_valid !== 1'b0) begin
      sb.fail($sformatf("o_ans_event_valid is %b", next.ans_event_valid));
    end else if (candidate != null && flush_kills(candidate)) begin
      suppressed_events++;
      suppressed_now = cycle <= candidate.trigger + 3;
      suppressed_due = candidate.trigger + 3;
    end else if (candidate != null && cycle + 1 >= candidate.trigger + 4 && !candidate.late_event &&
                 !(irq_live != null && irq_live.start + 3 == cycle && candidate.seq >= irq_live.kill_seq - 1)) begin
      candidate.late_event = 1'b1;
      sb.fail($sformatf("no event by cycle %0d for %s, %s, trigger report in cycle %0d",
                        candidate.trigger + 4, candidate.name(), candidate.fault_text(), candidate.trigger));
    end
  endfunction

  // Retirement: the oldest entry, with the record of its outcome
  function void check_retire(int cycle, avc_out_t next);
    avc_trap_entry head;
    int must;
    logic [FFLAGS_W-1:0] fflags;
    logic vxsat;
    retire_outcome_e outcome;
    int vstart;
    int vl;
    if (table_q.size() == 0) begin
      if (next.ret_valid !== 1'b0) sb.fail("o_ret_valid with an empty table");
      return;
    end
    head = at(0);
    if (next.ret_valid === 1'b1 && irq_held(cycle))
      sb.fail($sformatf("%s retired in an interrupt hold or accept cycle (%s)", head.name(),
                        irq_live != null ? irq_live.describe() : "no request"));
    if (next.ret_valid !== 1'b1) begin
      if (next.ret_valid !== 1'b0) sb.fail($sformatf("o_ret_valid is %b", next.ret_valid));

      // Record cycles, each from the retire cycle that its condition allows
      must = max2(irq_due(head.disp_cycle, 1) + 1, irq_due(last_ret_cycle - 1, 1) + 1);
      must = max2(must, head.owed_done() ? irq_due(head.owed_last_cpl(), 1) + 1 : NEVER);
      must = max2(must, head.resolved_cycle == NEVER ? NEVER : irq_due(head.resolved_cycle - 1, 1) + 1);
      must = max2(must, head.answered ? irq_due(head.ans_cycle - 1, 1) + 1 : NEVER);
      must = max2(must, head.rel_done_cycle == NEVER ? NEVER : irq_due(head.rel_done_cycle - 1, 1) + 1);
      if (head.decided) must = max2(must, irq_due(head.event_cycle - 1, 1) + 1);
      if (irq_held(cycle) && head.resolved_cycle <= cycle && head.answered && head.ans_cycle <= cycle &&
          head.owed_done() && head.owed_last_cpl() < cycle && head.rel_done_cycle <= cycle &&
          (!head.decided || head.event_cycle <= cycle))
        irq_held_retires++;
      if (!irq_held(cycle) && cycle + ret_lag >= must && !head.late_retire) begin
        head.late_retire = 1'b1;
        sb.fail($sformatf("head not retired by cycle %0d: %s, %s, %s", must, head.name(), head.timeline(),
                          head.fault_text()));
      end
      return;
    end

    // Conditions
    if (head.resolved_cycle > cycle) sb.fail({"retired unresolved: ", head.name()});
    if (!head.answered || head.ans_cycle > cycle + ret_lag)
      sb.fail({"retired before its answer: ", head.name()});
    if (head.decided && head.event_cycle > cycle)
      sb.fail($sformatf("record in the cycle of the event for %s", head.name()));
    if (!head.owed_done() || head.owed_last_cpl() >= cycle)
      sb.fail($sformatf("retired with groups %b of owed %b completed before this cycle: %s, %s", head.done,
                        head.owed, head.name(), head.fault_text()));
    if (head.rel_done_cycle > cycle)
      sb.fail($sformatf("store retired with release limit %0d of %0d: %s", head.rel_limit, head.stop,
                        head.name()));

    // Expected record
    outcome = RET_COMPLETE;
    vstart = 0;
    vl = int'(head.disp.vl);
    fflags = head.fflags;
    vxsat = head.vxsat;
    if (head.decided) begin
      logic [MAX_GROUPS-1:0] kept = head.below(head.stop) & head.done;
      case (head.kind)
        ANS_TRAP: outcome = RET_TRAPPED;
        ANS_TRIM: outcome = RET_TRIMMED;
        default: outcome = RET_INTERRUPTED;
      endcase
      if (head.kind == ANS_TRIM) vl = head.stop;
      else vstart = head.stop;
      fflags = '0;
      vxsat = 1'b0;
      for (int k = 0; k < MAX_GROUPS; k++)
        if (kept[k]) begin
          fflags |= head.group_fflags[k];
          vxsat |= head.group_vxsat[k];
        end
    end
    if (next.ret.tag !== head.tag || next.ret.stag !== head.disp.stag)
      sb.fail($sformatf("retire record tag %0d stag %0d, expected the oldest %s", next.ret.tag,
                        next.ret.stag, head.name()));
    if (next.ret.outcome !== outcome)
      sb.fail($sformatf("retire outcome %s, expected %s for %s", next.ret.outcome.name(), outcome.name(),
                        head.name()));
    if (next.ret.vstart !== VSTART_W'(vstart) || next.ret.vl !== VL_W'(vl))
      sb.fail($sformatf("retire vstart %0d vl %0d, expected %0d %0d for %s, %s", next.ret.vstart, next.ret.vl,
                        vstart, vl, head.name(), head.fault_text()));
    if (next.ret.fflags !== fflags || next.ret.vxsat !== vxsat)
      sb.fail($sformatf("retire fflags %b vxsat %b, expected %b %b for %s, %s", next.ret.fflags,
                        next.ret.vxsat, fflags, vxsat, head.name(), head.fault_text()));

    // Free the slot; a dispatch in this cycle may take it
    head.ret_cycle = cycle;
    if (head.instr != null) begin
      if (head.instr.retired || head.instr.squashed)
        sb.fail({"instruction retired twice or after its kill: ", head.name()});
      head.instr.retired = 1'b1;
      head.instr.ret_cycle = cycle + ret_lag;
      head.instr.ret = next.ret;
    end
    void'(table_q.pop_front());
    by_tag[head.tag] = null;
    last_ret_cycle = cycle + ret_lag;
    if (head.decided) last_decided_retire = cycle;
    irq_retired_since = 1'b1;
    if (reserved_valid && reserved_tag == head.tag) reserved_valid = 1'b0;
    if (table_q.size() > 0) begin
      avc_trap_entry next_head = at(0);
      next_head.head_since = cycle + 1;
    end
    sb.retired++;
  endfunction

  // Translation reports: cleared ranges and the lowest fault
  function void apply_xlate(int cycle, avc_in_t in);
    avc_trap_entry touched[$];
    for (int p = 0; p < XLATE_PORTS; p++) begin
      xlate_t x = in.xlate[p];
      avc_trap_entry e;
      int lo;
      int hi;
      bit again;
      string what;
      if (in.xlate_valid[p] !== 1'b1) continue;
      sb.xlates++;
      e = entry_of(int'(x.tag));
      lo = int'(x.lo);
      hi = int'(x.hi);
      what = $sformatf("translation report port %0d tag %0d %s [%0d, %0d]", p, x.tag,
                       x.fault ? "fault" : "clear", lo, hi);
      if (e == null && in_window(cycle)) begin
        window_drops++;
        continue;
      end
      if (e == null || !e.is_mem) begin
        illegal(ERR_XLATE_FREE, cycle, {what, " for a free or arithmetic entry"});
        continue;
      end

      // Nothing for M after the cycle of its event
      if (e.decided && cycle >= e.quiet_from)
        sb.fail($sformatf("%s: testbench reported after the %s of cycle %0d for %s", what,
                          e.kind == ANS_INTR ? "accept" : "event", e.quiet_from - 1, e.name()));
      again = 1'b0;
      foreach (touched[i]) if (touched[i] == e) again = 1'b1;
      if (x.fault) begin
        if (lo < e.vstart || lo >= e.evl) begin
          illegal(ERR_XLATE_RANGE, cycle, {what, " outside ", e.name()});
          continue;
        end
        if (e.elem_clear[lo] || e.elem_fault[lo])
          sb.fail($sformatf("%s: testbench reported element %0d twice", what, lo));
        e.elem_fault[lo] = 1'b1;
        if (!e.fault_valid || lo < e.fault_elem) begin
          if (e.decided) sb.fail({what, ": testbench sent a lower fault after the decision"});
          e.fault_valid = 1'b1;
          e.fault_elem = lo;
          e.fault_cause = x.cause;
          e.fault_tval = x.tval;
          e.settle_cycle = NEVER;
        end
      end else begin
        if (lo < e.vstart || hi >= e.evl || hi < lo) begin
          illegal(ERR_XLATE_RANGE, cycle, {what, " outside ", e.name()});
          continue;
        end
        for (int i = lo; i <= hi; i++) begin
          if ((e.elem_clear[i] && !again) || e.elem_fault[i])
            sb.fail($sformatf("%s: testbench reported element %0d twice", what, i));
          e.elem_clear[i] = 1'b1;
        end
      end
      touched.push_back(e);
    end

    foreach (touched[i]) begin
      avc_trap_entry e = touched[i];
      while (e.frontier < e.evl && e.elem_clear[e.frontier]) e.frontier++;
      for (int g = 0; g < MAX_GROUPS; g++)
        if (e.frontier_cycle[g] == NEVER && e.group_threshold(g) <= e.frontier)
          e.frontier_cycle[g] = cycle;
      if (e.frontier >= e.evl && !e.fault_valid && e.cleared_cycle == NEVER) e.cleared_cycle = cycle;
      if (e.fault_valid && e.settle_cycle == NEVER && e.frontier >= e.fault_elem) e.settle_cycle = cycle;
    end
  endfunction

  function void apply_completions(int cycle, avc_in_t in);
    for (int fu = 0; fu < NUM_FUS; fu++) begin
      complete_t c = in.cpl[fu];
      avc_trap_entry e;
      int k;
      string what;
      if (in.cpl_valid[fu] !== 1'b1) continue;
      sb.completions++;
      e = entry_of(int'(c.tag));
      what = $sformatf("FU %0d completion tag %0d group %0d field %0d", fu, c.tag, c.group, c.field);
      if (e == null) begin
        if (in_window(cycle)) window_drops++;
        else illegal(ERR_REPORT_FREE, cycle, {what, " for a free entry"});
        continue;
      end
      if (!e.owns(int'(c.group), int'(c.field))) begin
        illegal(ERR_GROUP_RANGE, cycle, {what, " outside ", e.name()});
        continue;
      end
      k = int'(c.group) * e.nf + int'(c.field);
      if (e.done[k]) begin
        illegal(ERR_DUP_COMPLETE, cycle, {what, " completed twice"});
        continue;
      end
      if (!e.granted[k]) sb.fail({what, ": testbench completed a group before its grant"});
      e.done[k] = 1'b1;
      e.fflags |= c.fflags;
      e.vxsat |= c.vxsat;
      e.group_fflags[k] = c.fflags;
      e.group_vxsat[k] = c.vxsat;
      e.cpl_cycle[k] = cycle;
      e.last_cpl_cycle = cycle;
    end
  endfunction

  // Killed in this cycle by the event or by the flush
  function bit killed_now(avc_entry e);
    return (event_entry != null && e.seq > event_entry.seq) || flush_kills(e) ||
        (irq_accepting != null && e.seq >= irq_accepting.kill_seq);
  endfunction

  function void apply_dispatch(int cycle, avc_in_t in, avc_out_t out, avc_instr presented, bit cut);
    avc_trap_entry e;
    vcu_tag_t tag;
    avc_entry producer;
    if (!(in.disp_valid === 1'b1 && out.disp_ready === 1'b1)) return;
    if (by_tag[out.disp_tag] != null && !cut)
      sb.fail($sformatf("dispatch given tag %0d, which is in use", out.disp_tag));
    // Copy the tag first: Verilator 5.052 leaves struct fields unmasked in constructor arguments
    tag = out.disp_tag;
    e = new(in.disp, tag, next_seq, cycle);
    next_seq++;
    e.instr = presented;
    if (table_q.size() == 0) e.head_since = cycle;
    if (in.disp.no_stop && in.disp.group_mode == GRP_SINGLE && in.disp.vstart != '0)
      illegal(ERR_REDUCE_VSTART, cycle, {"reduction with vstart not 0: ", e.name()});

    // Live only while the named producer stays in flight and is not killed now
    if (in.disp.chain_valid) begin
      producer = by_tag[in.disp.chain_tag];
      if (producer != null && !killed_now(producer)) begin
        e.chain_live = 1'b1;
        e.producer = producer;
      end
    end

    if (horizon_valid && stag_covered(in.disp.stag, horizon)) e.resolved_cycle = cycle + 1;
    if (!horizon_valid && irq_dropped_valid && stag_covered(in.disp.stag, irq_dropped_horizon)) irq_covered_dispatches++;
    table_q.push_back(e);
    by_tag[out.disp_tag] = e;
    next_tag = (int'(out.disp_tag) + 1) % NUM_ENTRIES;
    sb.dispatched++;
    if (presented != null) begin
      presented.dispatched = 1'b1;
      presented.tag = out.disp_tag;
      presented.disp_cycle = cycle;
      if (presented.seq != e.seq) sb.fail($sformatf("testbench sequence %0d, model %0d", presented.seq, e.seq));
    end
  endfunction

  // Kill at the end of the cycle, broadcast in the next one
  function void apply_kill(int cycle, avc_out_t next);
    logic [NUM_ENTRIES-1:0] mask = '0;
    avc_kill_rec rec;
    int first = -1;
    foreach (table_q[i])
      if (killed_now(table_q[i])) begin
        mask[table_q[i].tag] = 1'b1;
        if (first < 0) first = i;
      end

    if (mask != '0) begin
      if (next.kill_valid !== 1'b1 || next.kill_mask !== mask)
        sb.fail($sformatf("kill broadcast valid %b mask %b, expected mask %b (%s%s%s)", next.kill_valid,
                          next.kill_mask, mask, event_entry != null ? "event " : "",
                          irq_accepting != null ? "interrupt accept " : "",
                          flush_ok ? $sformatf("flush %0d", flush_tag) : ""));
    end else if (event_entry != null) begin
      if (next.kill_valid === 1'b1 && next.kill_mask === '0) empty_trap_pulses++;
      else if (next.kill_valid === 1'b0) empty_trap_quiet++;
      else sb.fail($sformatf("kill broadcast valid %b mask %b after an event with nothing younger",
                             next.kill_valid, next.kill_mask));
    end else if (next.kill_valid !== 1'b0) begin
      sb.fail($sformatf("kill broadcast valid %b mask %b, no kill expected", next.kill_valid, next.kill_mask));
    end

    // Record and apply the decision
    if (event_entry != null) begin
      avc_trap_entry e = event_entry;
      avc_event_rec ev = new();
      e.decided = 1'b1;
      e.decide_cycle = cycle;
      e.event_cycle = cycle + 1;
      e.quiet_from = cycle + 2;
      e.stop = e.fault_elem;
      e.owed = (e.groups & e.below(e.stop)) | e.granted;
      e.answered = 1'b1;
      e.ans_cycle = cycle + 1;
      last_ans_cycle = max2(last_ans_cycle, cycle + 1);

      // Pull the stored horizon back to M, because the scalar core gives the tags after M to new
      // instructions. It is dropped rather than set to M's tag: every later dispatch is younger than
      // M, and the scalar core may start the new tags 64 or more past M before its next horizon.
      if (horizon_valid && stag_older(e.disp.stag, horizon)) begin
        horizon_valid = 1'b0;
        horizon_pullbacks++;
      end
      if (e.is_store && e.rel_limit >= e.stop && e.rel_done_cycle == NEVER) e.rel_done_cycle = cycle;
      if (e.kind == ANS_TRAP) trap_count++;
      else trim_count++;
      sb.answers++;
      ev.cycle = cycle + 1;
      ev.answer = next.ans_event;
      ev.instr = e.instr;
      ev.trigger = e.trigger;
      ev.latency = ev.cycle - e.trigger;
      max_trap_latency = max2(max_trap_latency, ev.latency);
      events.push_back(ev);
      if (e.instr != null) begin
        e.instr.event_cycle = cycle + 1;
        e.instr.answer = next.ans_event;
        e.instr.ans_cycle = cycle + 1;
      end
    end
    if (irq_accepting != null) apply_irq_accept(cycle, irq_accepting, mask);
    if (first < 0) begin
      if (next.kill_valid === 1'b1) drain_end = cycle + KILL_DRAIN;
      return;
    end

    rec = new();
    rec.cycle = cycle + 1;
    rec.mask = mask;
    rec.by_trap = event_entry != null;
    rec.by_flush = flush_ok;
    rec.by_irq = irq_accepting != null;
    if (irq_accepting != null) begin
      irq_kill_count++;
      if (irq_accepting.merged_flush) irq_merged_flushes++;
    end else if (event_entry != null && flush_ok) merged_kill_count++;
    else if (event_entry != null) trap_kill_count++;
    else flush_kill_count++;
    next_tag = int'(table_q[first].tag);
    for (int i = table_q.size() - 1; i >= first; i--) begin
      avc_entry e = table_q[i];
      e.ret_cycle = cycle;
      by_tag[e.tag] = null;
      if (e.disp_cycle == cycle) dispatch_killed++;
      if (e.instr != null) begin
        e.instr.squashed = 1'b1;
        e.instr.kill_cycle = cycle;
        rec.instrs.push_front(e.instr);
      end
      if (reserved_valid && reserved_tag == e.tag) reserved_valid = 1'b0;
      sb.squashed++;
      table_q.delete(i);
    end
    kills.push_back(rec);
    drain_end = cycle + KILL_DRAIN;
  endfunction

  // A decided head that is resolved and still owes work moves to the reserved slot
  function void track_reserved(int cycle);
    avc_trap_entry head;
    if (table_q.size() == 0) return;
    head = at(0);
    if (head.decided && head.reserved_cycle == NEVER && head.event_cycle <= cycle &&
        head.resolved_cycle <= cycle && head.owes()) begin
      head.reserved_cycle = cycle + 1;
      reserved_valid = 1'b1;
      reserved_tag = head.tag;
      reserved_count++;
    end
  endfunction

  // Hold or accept cycle of a request under way
  function bit irq_held(int cycle);
    return irq_hold.exists(cycle);
  endfunction

  // Last cycle of a budget of latency cycles after trigger, stretched by the hold and accept cycles in it
  function int irq_due(int trigger, int latency);
    int due;
    if (trigger >= NEVER / 2) return NEVER;
    due = trigger + latency;
    if (trigger <= -NEVER / 2 || irq_hold.size() == 0) return due;
    for (int c = trigger + 1; c <= due; c++) if (irq_hold.exists(c)) due++;
    return due;
  endfunction

  // A resolved store has written once its release limit passed vstart, anything else once a group was granted
  function bit has_written(avc_trap_entry e, int cycle);
    if (e.resolved_cycle > cycle) return 1'b0;
    if (e.is_store) return e.rel_any && e.rel_limit > e.vstart;
    return e.granted != '0;
  endfunction

  function bit can_stop(avc_trap_entry e);
    return e.is_mem || (!e.disp.no_stop && $countones(e.groups) > 1);
  endfunction

  // First element of the element group after the highest granted one, or a store's release limit
  function int irq_stop_of(avc_trap_entry e);
    int highest = -1;
    if (e.is_store) return e.rel_limit;
    for (int k = 0; k < MAX_GROUPS; k++) if (e.granted[k]) highest = k / e.nf;
    return (highest + 1) * e.elems;
  endfunction

  // Only arithmetic entries that can stop, with no event outstanding
  function bit plain_table();
    foreach (table_q[i]) begin
      avc_trap_entry e = at(i);
      if (e.is_mem || e.disp.no_stop || (e.decided && e.kind != ANS_INTR)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The accept goes out exactly three cycles after the start, with the point chosen for T + 1
  function void check_irq_accept(int cycle, avc_out_t out);
    avc_irq_rec r = irq_live;
    irq_accepting = null;
    if (r == null || cycle != r.start + 3) begin
      if (out.irq_accept_valid !== 1'b0)
        sb.fail($sformatf("o_irq_accept_valid %b (stag %0d after %b idle %b vstart %0d) outside an accept cycle, %s",
                          out.irq_accept_valid, out.irq_accept.stag, out.irq_accept.after, out.irq_accept.idle,
                          out.irq_accept.vstart, r != null ? r.describe() : "no request under way"));
      return;
    end
    irq_accepting = r;
    r.accept = cycle;
    r.seen = out.irq_accept;
    if (r.point_case == IRQ_HEAD && table_q.size() == 0) begin
      r.point_case = IRQ_IDLE;
      r.point = null;
      r.instr = null;
      r.kill_seq = NEVER;
      r.expected = '0;
      r.expected.idle = 1'b1;
      irq_flushed_heads++;
    end
    if (out.irq_accept_valid !== 1'b1) begin
      sb.fail($sformatf("no interrupt accept for the %s, expected stag %0d after %b idle %b vstart %0d",
                        r.describe(), r.expected.stag, r.expected.after, r.expected.idle, r.expected.vstart));
      return;
    end
    if (out.irq_accept !== r.expected)
      sb.fail($sformatf("interrupt accept stag %0d after %b idle %b vstart %0d, expected %0d %b %b %0d for the %s",
                        out.irq_accept.stag, out.irq_accept.after, out.irq_accept.idle, out.irq_accept.vstart,
                        r.expected.stag, r.expected.after, r.expected.idle, r.expected.vstart, r.describe()));
  endfunction

  // Written after the last accept that was not idle, up to this cycle: a store by a release update in
  // that span, anything else in the cycle after a grant
  function bit written_since_point(avc_trap_entry e, int cycle);
    if (e.resolved_cycle > cycle) return 1'b0;
    if (e.is_store) return e.rel_cycle > irq_last_point && e.rel_cycle <= cycle;
    for (int k = 0; k < MAX_GROUPS; k++)
      if (e.granted[k] && e.grant_cycle[k] >= irq_last_point && e.grant_cycle[k] < cycle) return 1'b1;
    return 1'b0;
  endfunction

  // Progress condition of the start rule; empty_only drops the dispatch clause of the empty table
  function bit irq_progress(int cycle, avc_in_t in, avc_out_t out, avc_out_t next, bit empty_only);
    bit dispatched = in.disp_valid === 1'b1 && out.disp_ready === 1'b1;

    // A retirement in this cycle is not counted yet; it sets the flag for the next one
    if (irq_retired_since) return 1'b1;
    if (table_q.size() > 0 && written_since_point(at(0), cycle)) return 1'b1;
    if (table_q.size() > 0) return table_q[0].resolved_cycle <= cycle && !table_q[0].is_mem;
    return empty_only || !dispatched;
  endfunction

  // End the request at cycle, as a decision in that hold cycle does
  function void irq_supersede(int cycle);
    irq_live.cancel = cycle;
    irq_live.superseded = 1'b1;
    for (int c = cycle + 1; c <= irq_live.start + 3; c++) irq_hold.delete(c);
    for (int c = cycle + 2; c <= irq_live.start + 4; c++) irq_no_release.delete(c);
    irqs.push_back(irq_live);
    irq_cancels++;
    irq_live = null;
    irq_alt = null;
    irq_alt_no_release.delete();
  endfunction

  // Give up an unsure start for the reading in which the hidden decision was made, which starts the request
  // that irq_alt holds, if any, instead
  function void irq_take_alt();
    avc_irq_rec r = irq_live;
    for (int c = r.start + 1; c <= r.start + 3; c++) irq_hold.delete(c);
    for (int c = r.start + 1; c <= r.start + 4; c++) irq_no_release.delete(c);
    foreach (irq_alt_no_release[c]) irq_no_release[c] = 1'b1;
    irq_alt_no_release.delete();
    irq_hidden_starts++;
    irq_live = irq_alt;
    irq_alt = null;
    if (irq_live == null) return;
    for (int c = irq_live.start + 1; c <= irq_live.start + 3; c++) irq_hold[c] = 1'b1;
    for (int c = irq_live.start + 1; c <= irq_live.start + 4; c++) irq_no_release[c] = 1'b1;
  endfunction

  // A start in T that a hidden decision may have stopped holds until the block shows otherwise: a grant,
  // a ready, a retirement or a release in T + 1 or T + 2, or no accept in T + 3
  function void irq_settle_unsure(int cycle, avc_in_t in, avc_out_t out, avc_out_t next);
    bit busy;
    if (irq_live == null || !irq_live.unsure) return;
    if (cycle <= irq_live.start || cycle > irq_live.start + 2) return;
    busy = (out.wr_grant & in.wr_req_valid) != '0 || out.disp_ready === 1'b1 || out.rel_valid === 1'b1 ||
        next.ret_valid === 1'b1;
    if (busy || (cycle == irq_live.start + 2 && next.irq_accept_valid !== 1'b1)) irq_take_alt();
  endfunction

  // A decision that a same-cycle flush suppresses still supersedes the request, but no port shows it, so a
  // hold cycle with such a candidate is settled by the output of the accept cycle. For the first hold cycle
  // that output is seen at the start of the second one, before its checks.
  function void irq_resolve_suppressed(int cycle, avc_out_t next);
    if (irq_live == null || irq_live.suppressed_at < 0 || cycle != irq_live.start + 2) return;
    if (next.irq_accept_valid === 1'b1) return;
    irq_suppressed_supersedes++;
    irq_supersede(irq_live.suppressed_at);
  endfunction

  // Start and supersession, once the decision of this cycle is known and before retirement
  function void irq_request(int cycle, avc_in_t in, avc_out_t out, avc_out_t next);
    bit outstanding = 1'b0;
    bit stopped = 1'b0;
    foreach (table_q[i]) begin
      avc_trap_entry e = at(i);
      if (e.decided && e.kind == ANS_INTR) stopped = 1'b1;
      else if (e.decided) outstanding = 1'b1;
    end

    // A decision in a hold cycle supersedes the request, whose hold ends with this cycle; flushes never cancel
    if (irq_live != null) begin
      if (cycle == irq_live.start + 3) return;
      if (event_entry != null) begin
        irq_supersede(cycle);
        return;
      end
      if (suppressed_now && irq_live.suppressed_at < 0) irq_live.suppressed_at = cycle;
      if (irq_live.suppressed_at == cycle && cycle == irq_live.start + 2 && next.irq_accept_valid !== 1'b1) begin
        irq_suppressed_supersedes++;
        irq_supersede(cycle);
        return;
      end

      // Follow the other reading of an unsure start until its first start
      if (irq_live.unsure && irq_alt == null) irq_try_start(cycle, in, out, next, outstanding, stopped, 1'b1);
      return;
    end
    irq_try_start(cycle, in, out, next, outstanding, stopped, 1'b0);
  endfunction

  // Start rule for a cycle with no request under way. A decision that a same-cycle flush suppresses is seen
  // at no port. It stops the start when the latency bound makes it due in this cycle, and otherwise the start
  // is unsure until the block shows which way it went.
  function void irq_try_start(int cycle, avc_in_t in, avc_out_t out, avc_out_t next, bit outstanding,
                              bit stopped, bit alternative);
    bit progress;
    bit forced = suppressed_now && cycle >= suppressed_due;
    bit hidden = suppressed_now && !forced;
    avc_irq_rec r;

    // No release is picked in a cycle that meets every start condition but the decision and the dispatch
    if (in.irq_pending !== 1'b1 || !irq_armed) return;
    progress = irq_progress(cycle, in, out, next, 1'b0);
    if (!outstanding && !stopped && !suppressed_now && irq_progress(cycle, in, out, next, 1'b1)) begin
      if (alternative) irq_alt_no_release[cycle + 1] = 1'b1;
      else irq_no_release[cycle + 1] = 1'b1;
    end

    if (!alternative && irq_wait_since == NEVER) begin
      irq_wait_since = cycle;
      irq_wait_plain = 1'b1;
      irq_wait_stopped = 0;
      irq_wait_event = 0;
      irq_wait_progress = 0;
      irq_wait_behind = NEVER;
    end
    if (!alternative && irq_wait_behind == NEVER) begin
      bit dispatched = in.disp_valid === 1'b1 && out.disp_ready === 1'b1;
      if (table_q.size() == 0 ? !dispatched : table_q[0].resolved_cycle <= cycle && !table_q[0].is_mem)
        irq_wait_behind = cycle;
    end
    if (outstanding || stopped || event_entry != null || forced) begin
      if (alternative) return;
      if (forced && !outstanding && !stopped && event_entry == null) irq_hidden_waits++;
      irq_wait_cycles++;
      if (outstanding || event_entry != null || forced) irq_wait_event++;
      else irq_wait_stopped++;
      return;
    end
    if (!progress) begin
      if (alternative) return;
      irq_wait_progress++;
      irq_progress_waits++;
      return;
    end
    r = new();
    r.start = cycle;
    r.rise = irq_wait_since;
    r.waited_stopped = irq_wait_stopped;
    r.waited_event = irq_wait_event;
    r.waited_progress = irq_wait_progress;
    r.after_accept = irq_wait_since - irq_last_accept;
    r.behind = min2(irq_wait_behind, cycle);
    if (alternative) begin
      irq_alt = r;
      return;
    end
    r.unsure = hidden;
    if (hidden) irq_unsure_starts++;
    irq_live = r;
    for (int c = cycle + 1; c <= cycle + 3; c++) irq_hold[c] = 1'b1;
    for (int c = cycle + 1; c <= cycle + 4; c++) irq_no_release[c] = 1'b1;
  endfunction

  // Point from the entries valid in T + 1, with the grants up to T and the release limits of T + 1
  function void choose_point(avc_irq_rec r);
    avc_trap_entry written = null;
    r.expected = '0;

    // Called after the retirement of T, which the point counts
    r.retired_before = irq_retired_since;
    for (int i = table_q.size() - 1; i >= 0 && written == null; i--) if (has_written(at(i), r.start + 1)) written = at(i);
    if (written != null) begin
      r.point = written;
      r.instr = written.instr;
      r.stop = irq_stop_of(written);
      r.kill_seq = written.seq + 1;
      r.expected.stag = written.disp.stag;
      r.expected.tag = written.tag;
      if (can_stop(written) && r.stop < written.evl) begin
        r.point_case = IRQ_STOP;
        r.expected.vstart = VSTART_W'(r.stop);
      end else begin
        r.point_case = IRQ_AFTER;
        r.expected.after = 1'b1;
      end
    end else if (table_q.size() > 0 && !r.retired_before && table_q[0].resolved_cycle <= r.start &&
                 !table_q[0].is_mem) begin
      r.point_case = IRQ_AFTER;
      r.point = at(0);
      r.instr = at(0).instr;
      r.stop = at(0).evl;
      r.kill_seq = at(0).seq + 1;
      r.expected.stag = at(0).disp.stag;
      r.expected.tag = at(0).tag;
      r.expected.after = 1'b1;
      irq_after_head++;
    end else if (table_q.size() > 0) begin
      r.point_case = IRQ_HEAD;
      r.point = at(0);
      r.instr = at(0).instr;
      r.stop = at(0).vstart;
      r.kill_seq = at(0).seq;
      r.expected.stag = at(0).disp.stag;
      r.expected.tag = at(0).tag;
      r.expected.vstart = at(0).disp.vstart;
    end else begin
      r.point_case = IRQ_IDLE;
      r.kill_seq = NEVER;
      r.expected.idle = 1'b1;
    end
  endfunction

  // Accept cycle: forget the horizon, and stop the point at S as if an event were decided
  function void apply_irq_accept(int cycle, avc_irq_rec r, logic [NUM_ENTRIES-1:0] mask);
    avc_trap_entry y;
    r.kill_mask = mask;
    foreach (table_q[i]) if (flush_kills(table_q[i])) r.merged_flush = 1'b1;
    foreach (table_q[i]) if (!mask[table_q[i].tag] && table_q[i].instr != null) r.survivors.push_back(table_q[i].instr);
    if (horizon_valid) begin
      horizon_valid = 1'b0;
      irq_horizon_drops++;
      irq_dropped_valid = 1'b1;
      irq_dropped_horizon = horizon;
    end
    if (r.instr != null) begin
      r.instr.irq_cycle = cycle;
      r.instr.irq_accept = r.seen;
    end
    if (r.point_case != IRQ_STOP) return;
    void'($cast(y, r.point));
    y.decided = 1'b1;
    y.kind = ANS_INTR;
    y.decide_cycle = cycle;
    y.event_cycle = cycle + 1;
    y.quiet_from = cycle + 1;
    y.stop = r.stop;
    y.owed = (y.groups & y.below(y.stop)) | y.granted;
    if (!y.answered) begin
      y.answered = 1'b1;
      y.ans_cycle = cycle;
      if (y.instr != null) y.instr.ans_cycle = cycle;
      last_ans_cycle = max2(last_ans_cycle, cycle);
      sb.answers++;
    end
    if (y.is_store && y.rel_limit >= y.stop && y.rel_done_cycle == NEVER) y.rel_done_cycle = cycle;
  endfunction

  // Point snapshot after the start cycle, the accept record, and arming for the next cycle
  function void irq_track(int cycle, avc_in_t in, bit cut);
    bit pending = in.irq_pending === 1'b1;
    if (irq_held(cycle))
      foreach (table_q[i])
        if (table_q[i].rel_ready_since <= cycle) begin
          irq_held_releases++;
          break;
        end
    if (in.resolve_valid === 1'b1) irq_dropped_valid = 1'b0;
    if (irq_live != null && irq_live.start == cycle && !cut) choose_point(irq_live);
    if (irq_alt != null && irq_alt.start == cycle && !cut) choose_point(irq_alt);
    if (irq_wait_since != NEVER && !plain_table()) irq_wait_plain = 1'b0;
    if (irq_accepting != null) begin
      avc_irq_rec r = irq_accepting;
      r.plain = irq_wait_plain;
      r.latency = cycle - r.rise;
      irq_case_count[r.point_case]++;
      irq_max_latency = max2(irq_max_latency, r.latency);
      if (r.plain) irq_max_plain_latency = max2(irq_max_plain_latency, r.latency);
      irqs.push_back(r);
      irq_live = null;
      irq_alt = null;
      irq_alt_no_release.delete();
      irq_wait_since = NEVER;
      irq_last_accept = cycle;
      if (r.point_case != IRQ_IDLE) begin
        irq_retired_since = 1'b0;
        irq_last_point = cycle;
      end
    end else if (!pending && irq_live == null) begin
      irq_wait_since = NEVER;
    end
    irq_armed = !pending || (irq_armed && irq_accepting == null);
    irq_accepting = null;
  endfunction

  // Cycles from the rise to the last retire record that the scalar core waits for before it takes the
  // interrupt: the entries the accept keeps, or the accept itself when it keeps none
  function int irq_take_cycle(avc_irq_rec r);
    int take = r.accept;
    foreach (r.survivors[i]) begin
      if (!r.survivors[i].retired) return -1;
      take = max2(take, r.survivors[i].ret_cycle);
    end
    return take;
  endfunction

  function string irq_take_text(output int worst);
    int count;
    int total;
    avc_irq_rec slowest;
    worst = -1;
    foreach (irqs[i]) begin
      int take;
      if (irqs[i].accept < 0) continue;
      take = irq_take_cycle(irqs[i]);
      if (take < 0) continue;
      count++;
      total += take - irqs[i].rise;
      if (take - irqs[i].rise > worst) begin
        worst = take - irqs[i].rise;
        slowest = irqs[i];
      end
    end
    if (count == 0) return "no interrupt taken";
    return $sformatf("rise to the last retire record before the interrupt is taken: max %0d cycles, mean %0.1f over %0d accepts, slowest %s, %s",
                     worst, real'(total) / count, count, slowest.describe(), slowest.wait_text());
  endfunction

  function string irq_counts();
    return $sformatf({"interrupt accepts stop %0d after %0d head %0d idle %0d, cancelled %0d, kills %0d merged with a flush %0d, ",
                      "horizons dropped %0d with %0d dispatches under the dropped one, cycles waiting on an event or a stopped entry %0d, ",
                      "max latency %0d (%0d behind plain arithmetic); held back in hold cycles: requests %0d dispatches %0d ",
                      "retirements %0d decisions %0d releases %0d; requests held behind a reserved interrupted entry %0d; ",
                      "cycles waiting for progress %0d, accepts after an unwritten head %0d, head points flushed to idle %0d, ",
                      "requests superseded by a decision that a flush suppressed %0d, starts held by a due decision that a flush ",
                      "suppressed %0d, starts that such a decision could have held %0d of which given up %0d"},
                     irq_case_count[IRQ_STOP], irq_case_count[IRQ_AFTER], irq_case_count[IRQ_HEAD],
                     irq_case_count[IRQ_IDLE], irq_cancels, irq_kill_count, irq_merged_flushes,
                     irq_horizon_drops, irq_covered_dispatches, irq_wait_cycles, irq_max_latency,
                     irq_max_plain_latency, irq_held_requests, irq_held_dispatches, irq_held_retires,
                     irq_held_decisions, irq_held_releases, irq_reserved_waits, irq_progress_waits, irq_after_head,
                     irq_flushed_heads, irq_suppressed_supersedes, irq_hidden_waits, irq_unsure_starts,
                     irq_hidden_starts);
  endfunction

  function string trap_counts();
    return $sformatf("traps %0d trims %0d, kills by trap %0d by flush %0d merged %0d, dispatches killed %0d, suppressed events %0d, empty trap kills pulsed %0d quiet %0d, reserved %0d, window drops %0d, max trap latency %0d, horizon pullbacks %0d",
                     trap_count, trim_count, trap_kill_count, flush_kill_count, merged_kill_count,
                     dispatch_killed, suppressed_events, empty_trap_pulses, empty_trap_quiet,
                     reserved_count, window_drops, max_trap_latency, horizon_pullbacks);
  endfunction
endclass
