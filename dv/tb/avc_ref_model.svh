// Transaction-level reference model of avc_vcu

// One instruction in flight, as the model tracks it
class avc_entry;
  avc_instr instr;
  dispatch_t disp;
  int seq;
  vcu_tag_t tag;
  int disp_cycle;
  bit is_mem;
  bit is_load;
  bit is_store;
  logic [MAX_GROUPS-1:0] groups;
  int nf;
  int elems;
  int vstart;
  int evl;

  int resolved_cycle = NEVER;

  // Translation state
  bit elem_clear[MAX_ELEMS];
  int frontier;
  int cleared_cycle = NEVER;
  int frontier_cycle[MAX_GROUPS];

  // Grants and completions
  logic [MAX_GROUPS-1:0] granted;
  logic [MAX_GROUPS-1:0] done;
  int last_cpl_cycle = -1;
  logic [FFLAGS_W-1:0] fflags;
  logic vxsat;

  // Answer, release and retirement
  bit answered;
  int ans_cycle = NEVER;
  int rel_limit;
  bit rel_any;
  int rel_done_cycle = NEVER;
  int rel_ready_since = NEVER;
  int ret_cycle = NEVER;
  bit late;
  bit late_retire;

  // Chaining
  bit chain_live;
  avc_entry producer;

  function new(dispatch_t d, vcu_tag_t tag, int seq, int cycle);
    this.disp = d;
    this.tag = tag;
    this.seq = seq;
    disp_cycle = cycle;
    is_load = d.op_class == FU_LOAD;
    is_store = d.op_class == FU_STORE;
    is_mem = is_load || is_store;
    groups = dispatch_groups(d);
    nf = is_mem ? int'(d.nf_m1) + 1 : 1;
    elems = elems_per_group(d.eew);
    vstart = int'(d.vstart);
    evl = int'(d.evl);
    granted = '0;
    done = '0;
    fflags = '0;
    vxsat = 1'b0;
    foreach (frontier_cycle[g]) frontier_cycle[g] = NEVER;

    // Entries without elements are cleared and complete at dispatch
    if (!is_mem || vstart >= evl) cleared_cycle = cycle;
    frontier = vstart < evl ? vstart : evl;
    rel_limit = vstart;
    if (groups == '0) last_cpl_cycle = cycle;
    if (!is_store || vstart >= evl) rel_done_cycle = cycle;
  endfunction

  // Last element plus one that load element group g needs cleared
  function int group_threshold(int g);
    return min2((g + 1) * elems, evl);
  endfunction

  function bit owns(int group, int field);
    int k;
    if (field >= nf) return 1'b0;
    k = group * nf + field;
    if (k >= MAX_GROUPS) return 1'b0;
    return groups[k];
  endfunction

  function bit finished();
    return (done & groups) == groups;
  endfunction

  function string timeline();
    return $sformatf("dispatched %0d resolved %0d cleared %0d answered %0d completed %b/%b last %0d released %0d/%0d at %0d",
                     disp_cycle, resolved_cycle, cleared_cycle, ans_cycle, done, groups, last_cpl_cycle,
                     rel_limit, evl, rel_done_cycle);
  endfunction

  function string name();
    return $sformatf("tag %0d stag %0d seq %0d (%s)", tag, disp.stag, seq,
                     instr != null ? instr.describe() : disp.op_class.name());
  endfunction
endclass

class avc_ref_model;
  avc_scoreboard sb;

  // Table in dispatch order and by VCU tag
  avc_entry table_q[$];
  avc_entry by_tag[NUM_ENTRIES];
  int next_tag;
  int next_seq;
  int answered_count;
  int last_ans_cycle;
  int last_ret_cycle;

  // Resolution horizon
  bit horizon_valid;
  scalar_tag_t horizon;

  // Settled query expected in the next cycle
  bit query_prev;
  bit settled_expected;

  // Error bits a test provokes on purpose, and bits that illegal input set
  logic [ERR_W-1:0] expect_err_bits;
  logic [ERR_W-1:0] err_predicted;
  int err_cycle[ERR_W];

  // Statistics
  int full_cycles;
  string release_wait_note;
  int dispatch_on_retire;
  int max_mem_answer_wait;
  int max_release_wait;

  function new(avc_scoreboard sb);
    this.sb = sb;
    expect_err_bits = '0;
    clear_state();
  endfunction

  function void clear_state();
    table_q.delete();
    foreach (by_tag[t]) by_tag[t] = null;
    next_tag = 0;
    answered_count = 0;
    last_ans_cycle = -NEVER;
    last_ret_cycle = -NEVER;
    horizon_valid = 1'b0;
    query_prev = 1'b0;
    settled_expected = 1'b0;
    err_predicted = '0;
  endfunction

  function int size();
    return table_q.size();
  endfunction

  // Cycle of the report that cleared the last memory entry older than position index
  function int older_mem_clear_cycle(int index);
    int latest = -NEVER;
    for (int i = 0; i < index; i++)
      if (table_q[i].is_mem) latest = max2(latest, table_q[i].cleared_cycle);
    return latest;
  endfunction

  function int position(avc_entry e);
    return e.seq - table_q[0].seq;
  endfunction

  // Record illegal input: expected when the test provokes it
  function void illegal(int bit_index, int cycle, string msg);
    if (expect_err_bits[bit_index]) begin
      if (!err_predicted[bit_index]) err_cycle[bit_index] = cycle;
      err_predicted[bit_index] = 1'b1;
    end else begin
      sb.fail($sformatf("testbench sent illegal input: %s", msg));
    end
  endfunction

  // The head retires in cycle R and its record is on the port in R + 1, so every cycle is
  // checked one cycle late, against the record of the cycle after it.
  int ret_lag = 1;
  bit held;
  int held_cycle;
  avc_in_t held_in;
  avc_out_t held_out;
  avc_instr held_presented;

  function void step(int cycle, avc_in_t in, avc_out_t out, avc_instr presented);
    if (held) begin
      avc_out_t merged = held_out;
      merged.ret_valid = out.ret_valid;
      merged.ret = out.ret;
      step_cycle(held_cycle, held_in, merged, held_presented, in.rst_n !== 1'b1);
      held = 1'b0;
    end
    if (in.rst_n !== 1'b1) begin
      step_cycle(cycle, in, out, presented, 1'b0);
      return;
    end
    held = 1'b1;
    held_cycle = cycle;
    held_in = in;
    held_out = out;
    held_presented = presented;
  endfunction

  // Check the held cycle at the end of a run; an idle table sends no record after it
  function void flush();
    avc_out_t merged;
    if (!held) return;
    merged = held_out;
    merged.ret_valid = 1'b0;
    step_cycle(held_cycle, held_in, merged, held_presented, 1'b0);
    held = 1'b0;
  endfunction

  // Check one cycle and apply its transfers; record_cut means reset hid its record
  function void step_cycle(int cycle, avc_in_t in, avc_out_t out, avc_instr presented, bit record_cut);
    sb.cycle = cycle;
    if (in.rst_n !== 1'b1) begin
      check_reset(cycle, out);
      return;
    end
    check_static(cycle, out);
    check_settled(cycle, out);
    expect_settled(cycle, in, out);
    check_chain(cycle, out);
    if (!record_cut) check_ready(cycle, in, out);
    check_grants(cycle, in, out);
    check_answers(cycle, out);
    check_release(cycle, out);
    if (!record_cut) check_retire(cycle, out);

    apply_xlate(cycle, in);
    apply_completions(cycle, in);
    apply_dispatch(cycle, in, out, presented, record_cut);
    apply_resolution(cycle, in);
    track_release_ready(cycle);
  endfunction

  // First cycle in which each store could take a further release
  function void track_release_ready(int cycle);
    bit older_done = 1'b1;
    foreach (table_q[i]) begin
      avc_entry e = table_q[i];
      if (e.is_store && e.rel_done_cycle == NEVER) begin
        if (older_done && e.resolved_cycle <= cycle + 1 && e.frontier > e.rel_limit &&
            e.rel_ready_since == NEVER)
          e.rel_ready_since = cycle + 1;
        older_done = 1'b0;
      end
      if (e.is_mem && e.cleared_cycle > cycle) older_done = 1'b0;
    end
  endfunction

  // Reset: every transfer refused and every valid, grant, request and accept low
  function void check_reset(int cycle, avc_out_t out);
    sb.check(out.disp_ready === 1'b0, "o_disp_ready high during reset");
    sb.check(out.wr_grant === '0, $sformatf("o_wr_grant %b during reset", out.wr_grant));
    sb.check(out.ans_valid === 1'b0, "o_ans_valid high during reset");
    sb.check(out.ans_event_valid === 1'b0, "o_ans_event_valid high during reset");
    sb.check(out.ret_valid === 1'b0, "o_ret_valid high during reset");
    sb.check(out.kill_valid === 1'b0, "o_kill_valid high during reset");
    sb.check(out.rel_valid === 1'b0, "o_rel_valid high during reset");
    sb.check(out.irq_accept_valid === 1'b0, "o_irq_accept_valid high during reset");
    sb.check(out.fu_ce_req === '0, $sformatf("o_fu_ce_req %b during reset", out.fu_ce_req));
    sb.check(out.lane_ce_req === '0, $sformatf("o_lane_ce_req %b during reset", out.lane_ce_req));
    foreach (table_q[i]) begin
      sb.discarded++;
      if (table_q[i].instr != null) table_q[i].instr.discarded = 1'b1;
    end
    clear_state();
  endfunction

  // Outputs that are constant while traps, kills, interrupts and power control are absent
  function void check_static(int cycle, avc_out_t out);
    logic [ERR_W-1:0] allowed;
    allowed = expect_err_bits & err_predicted;
    if ((out.err_status & ~allowed) !== '0)
      sb.fail($sformatf("o_err_status %b, expected %b", out.err_status, allowed));
    for (int b = 0; b < ERR_W; b++)
      if (err_predicted[b] && cycle > err_cycle[b] + 3 && out.err_status[b] !== 1'b1)
        sb.fail($sformatf("o_err_status bit %0d not set after the illegal input in cycle %0d", b,
                          err_cycle[b]));
    sb.check(out.kill_valid === 1'b0, "o_kill_valid high");
    sb.check(out.ans_event_valid === 1'b0, "o_ans_event_valid high, no trap or trim is possible");
    sb.check(out.irq_accept_valid === 1'b0, "o_irq_accept_valid high");
    sb.check(out.fu_ce_req === '1, $sformatf("o_fu_ce_req %b, expected all high", out.fu_ce_req));
    sb.check(out.lane_ce_req === '1, $sformatf("o_lane_ce_req %b, expected all high",
                                               out.lane_ce_req));
  endfunction

  // Settled answers the query of the previous cycle and is low otherwise
  function void check_settled(int cycle, avc_out_t out);
    if (out.flagq_settled !== settled_expected)
      sb.fail($sformatf("o_flagq_settled %b, expected %b%s", out.flagq_settled, settled_expected,
                        query_prev ? "" : " after a cycle without a query"));
  endfunction

  // Entries valid in the query cycle count, the one retiring in it too
  function void expect_settled(int cycle, avc_in_t in, avc_out_t out);
    query_prev = in.flagq_valid === 1'b1;
    settled_expected = 1'b0;
    if (!query_prev) return;
    sb.queries++;
    settled_expected = 1'b1;
    foreach (table_q[i])
      if ((table_q[i].disp.flag_fp || table_q[i].disp.flag_sat) &&
          stag_older(table_q[i].disp.stag, in.flagq_stag))
        settled_expected = 1'b0;
  endfunction

  // Chaining levels for every VCU tag
  function void check_chain(int cycle, avc_out_t out);
    for (int t = 0; t < NUM_ENTRIES; t++) begin
      avc_entry e = by_tag[t];
      if (e == null) begin
        if (out.chain_live[t] !== 1'b0 || out.chain_groups[t] !== '0)
          sb.fail($sformatf("free tag %0d: o_chain_live %b o_chain_groups %b, expected 0", t,
                            out.chain_live[t], out.chain_groups[t]));
      end else if (e.chain_live && e.producer.ret_cycle >= cycle) begin
        logic [MAX_GROUPS-1:0] mask = e.producer.groups;
        if (out.chain_live[t] !== 1'b1)
          sb.fail($sformatf("o_chain_live low for %s, producer %s in flight", e.name(),
                            e.producer.name()));
        if (out.chain_groups[t] !== (e.producer.done | ~mask))
          sb.fail($sformatf("o_chain_groups %b for %s, producer completed %b of %b",
                            out.chain_groups[t], e.name(), e.producer.done & mask, mask));
      end else begin
        if (out.chain_live[t] !== 1'b0 || out.chain_groups[t] !== '1)
          sb.fail($sformatf("tag %0d not live: o_chain_live %b o_chain_groups %b, expected 0 and all ones",
                            t, out.chain_live[t], out.chain_groups[t]));
      end
    end
  endfunction

  // Ready when an entry is free or the head retires now
  function void check_ready(int cycle, avc_in_t in, avc_out_t out);
    bit expected = table_q.size() < NUM_ENTRIES || out.ret_valid === 1'b1;
    if (table_q.size() == NUM_ENTRIES) begin
      full_cycles++;
      if (in.disp_valid === 1'b1 && out.disp_ready === 1'b1) dispatch_on_retire++;
    end
    if (out.disp_ready !== expected)
      sb.fail($sformatf("o_disp_ready %b with %0d entries and o_ret_valid %b", out.disp_ready,
                        table_q.size(), out.ret_valid));
    if (in.disp_valid === 1'b1 && out.disp_ready === 1'b1 && out.disp_tag !== vcu_tag_t'(next_tag))
      sb.fail($sformatf("o_disp_tag %0d, expected %0d", out.disp_tag, next_tag));
  endfunction

  // Grant legality and latency for every request
  function void check_grants(int cycle, avc_in_t in, avc_out_t out);
    for (int fu = 0; fu < NUM_FUS; fu++) begin
      write_req_t req = in.wr_req[fu];
      avc_entry e;
      int group;
      int field;
      int k;
      bit legal;
      int must;
      int older;
      string what;
      if (in.wr_req_valid[fu] !== 1'b1) begin
        if (out.wr_grant[fu] !== 1'b0)
          sb.fail($sformatf("o_wr_grant[%0d] high without a request", fu));
        continue;
      end
      e = by_tag[req.tag];
      group = int'(req.group);
      field = int'(req.field);
      what = $sformatf("FU %0d request tag %0d group %0d field %0d", fu, req.tag, group, field);
      if (e == null) begin
        illegal(ERR_REPORT_FREE, cycle, {what, " for a free entry"});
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
      if (e.granted[k]) sb.fail({what, ": testbench requested a granted group again"});

      // Legal from the cycle after each event, required by the stated latency
      if (e.is_store) begin
        legal = 1'b1;
        must = e.disp_cycle + 1;
      end else begin
        older = older_mem_clear_cycle(position(e));
        legal = e.resolved_cycle <= cycle && older < cycle;
        must = max2(e.resolved_cycle, older == -NEVER ? -NEVER : older + 2);
        if (older == NEVER) must = NEVER;
        if (e.is_load) begin
          int reached = e.frontier_cycle[group];
          legal = legal && reached < cycle;
          must = reached == NEVER ? NEVER : max2(must, reached + 3);
        end
      end

      if (out.wr_grant[fu] === 1'b1) begin
        sb.grants++;
        if (!legal)
          sb.fail($sformatf("%s granted for %s: resolved from %0d, older memory cleared %0d, frontier %0d",
                            what, e.name(), e.resolved_cycle, older_mem_clear_cycle(position(e)),
                            e.frontier));
        if (out.wr_elem_limit[fu] !== VL_W'(e.evl))
          sb.fail($sformatf("%s: o_wr_elem_limit %0d, expected evl %0d", what,
                            out.wr_elem_limit[fu], e.evl));
        e.granted[k] = 1'b1;
      end else if (out.wr_grant[fu] === 1'b0) begin
        if (cycle >= must)
          sb.fail($sformatf("%s not granted for %s, due by cycle %0d", what, e.name(), must));
      end else begin
        sb.fail($sformatf("o_wr_grant[%0d] is %b", fu, out.wr_grant[fu]));
      end
    end
  endfunction

  // Cannot-trap horizon: in order, exactly once, only over answerable entries
  function void check_answers(int cycle, avc_out_t out);
    avc_entry first;
    if (out.ans_valid === 1'b1) begin
      int last = -1;
      int previous = last_ans_cycle;
      for (int i = answered_count; i < table_q.size(); i++)
        if (table_q[i].disp.stag == out.ans_stag) last = i;
      if (last < 0) begin
        sb.fail($sformatf("o_ans_stag %0d names no unanswered entry", out.ans_stag));
      end else begin
        for (int i = answered_count; i <= last; i++) begin
          avc_entry e = table_q[i];
          if (e.disp_cycle >= cycle) sb.fail({"answer in the dispatch cycle of ", e.name()});
          if (e.is_mem && e.cleared_cycle >= cycle)
            sb.fail({"cannot-trap answer before the memory entry cleared: ", e.name()});
          if (e.is_mem)
            max_mem_answer_wait = max2(max_mem_answer_wait, cycle - max2(e.cleared_cycle, previous));
          previous = cycle;
          e.answered = 1'b1;
          e.ans_cycle = cycle;
          if (e.instr != null) e.instr.ans_cycle = cycle;
          sb.answers++;
        end
        answered_count = last + 1;
        last_ans_cycle = cycle;
      end
    end

    // Arithmetic entries are answered within 2 cycles of dispatch or of the older answer, and
    // cleared memory entries within 4 cycles of the clearing report or of the older answer
    if (answered_count < table_q.size()) begin
      int due;
      first = table_q[answered_count];
      if (!first.is_mem) due = max2(first.disp_cycle, last_ans_cycle) + 2;
      else if (first.cleared_cycle == NEVER) due = NEVER;
      else due = max2(first.cleared_cycle, last_ans_cycle) + 4;
      if (cycle >= due && !first.late) begin
        first.late = 1'b1;
        sb.fail($sformatf("entry not answered by cycle %0d: %s, %s", due, first.name(), first.timeline()));
      end
    end
  endfunction

  // Store release: age order, growing limit, below the frontier
  function void check_release(int cycle, avc_out_t out);
    avc_entry e;
    int limit;
    int index;
    if (out.rel_valid !== 1'b1) return;
    sb.releases++;
    e = by_tag[out.rel.tag];
    limit = int'(out.rel.limit);
    if (e == null || !e.is_store) begin
      sb.fail($sformatf("o_rel for tag %0d, which holds no store", out.rel.tag));
      return;
    end
    index = position(e);
    for (int i = 0; i < index; i++)
      if (table_q[i].is_store && table_q[i].rel_done_cycle == NEVER)
        sb.fail($sformatf("release of %s before the older store %s is released", e.name(),
                          table_q[i].name()));
    if (e.resolved_cycle > cycle) sb.fail({"release of an unresolved store ", e.name()});
    if (older_mem_clear_cycle(index) >= cycle)
      sb.fail({"release while an older memory entry has not cleared: ", e.name()});
    if (limit > e.frontier)
      sb.fail($sformatf("release limit %0d above the frontier %0d of %s", limit, e.frontier, e.name()));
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
    e.rel_ready_since = NEVER;
    if (limit >= e.evl && e.rel_done_cycle == NEVER) e.rel_done_cycle = cycle;
  endfunction

  // Retirement: head only, conditions met, record contents and latency
  function void check_retire(int cycle, avc_out_t out);
    avc_entry head;
    int must;
    if (table_q.size() == 0) begin
      if (out.ret_valid !== 1'b0) sb.fail("o_ret_valid with an empty table");
      return;
    end
    head = table_q[0];
    if (out.ret_valid !== 1'b1) begin
      if (out.ret_valid !== 1'b0) sb.fail($sformatf("o_ret_valid is %b", out.ret_valid));
      must = max2(head.disp_cycle + 2, last_ret_cycle + 1);
      must = max2(must, head.finished() ? head.last_cpl_cycle + 2 : NEVER);
      must = max2(must, head.resolved_cycle == NEVER ? NEVER : head.resolved_cycle + 1);
      must = max2(must, head.answered ? head.ans_cycle + 1 : NEVER);
      must = max2(must, head.rel_done_cycle == NEVER ? NEVER : head.rel_done_cycle + 1);
      if (cycle + ret_lag >= must && !head.late_retire) begin
        head.late_retire = 1'b1;
        sb.fail($sformatf("head not retired by cycle %0d: %s, %s", must, head.name(), head.timeline()));
      end
      return;
    end

    // Conditions; the answer is a port event, compared with the record cycle
    if (head.resolved_cycle > cycle) sb.fail({"retired unresolved: ", head.name()});
    if (!head.answered || head.ans_cycle > cycle + ret_lag)
      sb.fail({"retired before its answer: ", head.name()});
    if (!head.finished() || head.last_cpl_cycle >= cycle)
      sb.fail($sformatf("retired with groups %b of %b completed before this cycle: %s", head.done,
                        head.groups, head.name()));
    if (head.rel_done_cycle > cycle)
      sb.fail($sformatf("store retired with release limit %0d of %0d: %s", head.rel_limit,
                        head.evl, head.name()));

    // Record
    if (out.ret.tag !== head.tag || out.ret.stag !== head.disp.stag)
      sb.fail($sformatf("retire record tag %0d stag %0d, expected head %s", out.ret.tag,
                        out.ret.stag, head.name()));
    if (out.ret.outcome !== RET_COMPLETE)
      sb.fail($sformatf("retire outcome %0d for %s", out.ret.outcome, head.name()));
    if (out.ret.vstart !== '0) sb.fail($sformatf("retire vstart %0d for %s", out.ret.vstart, head.name()));
    if (out.ret.vl !== head.disp.vl)
      sb.fail($sformatf("retire vl %0d, expected %0d for %s", out.ret.vl, head.disp.vl, head.name()));
    if (out.ret.fflags !== head.fflags || out.ret.vxsat !== head.vxsat)
      sb.fail($sformatf("retire fflags %b vxsat %b, expected %b %b for %s", out.ret.fflags,
                        out.ret.vxsat, head.fflags, head.vxsat, head.name()));

    // Free the slot; a dispatch in this cycle may take it
    head.ret_cycle = cycle;
    if (head.instr != null) begin
      if (head.instr.retired) sb.fail({"instruction retired twice: ", head.name()});
      head.instr.retired = 1'b1;
      head.instr.ret_cycle = cycle + ret_lag;
      head.instr.ret = out.ret;
    end
    void'(table_q.pop_front());
    answered_count--;
    by_tag[head.tag] = null;
    last_ret_cycle = cycle + ret_lag;
    sb.retired++;
  endfunction

  function bit listed(avc_entry list[$], avc_entry e);
    foreach (list[i]) if (list[i] == e) return 1'b1;
    return 1'b0;
  endfunction

  // Translation reports clear elements; the frontier and cleared state follow
  function void apply_xlate(int cycle, avc_in_t in);
    avc_entry touched[$];
    for (int p = 0; p < XLATE_PORTS; p++) begin
      xlate_t x = in.xlate[p];
      avc_entry e;
      int lo;
      int hi;
      string what;
      if (in.xlate_valid[p] !== 1'b1) continue;
      sb.xlates++;
      e = by_tag[x.tag];
      lo = int'(x.lo);
      hi = int'(x.hi);
      what = $sformatf("translation report port %0d tag %0d [%0d, %0d]", p, x.tag, lo, hi);
      if (e == null || !e.is_mem) begin
        illegal(ERR_XLATE_FREE, cycle, {what, " for a free or arithmetic entry"});
        continue;
      end
      if (x.fault) begin
        sb.fail({what, ": fault reports are not modelled in this testbench"});
        continue;
      end
      if (lo < e.vstart || hi >= e.evl || hi < lo) begin
        illegal(ERR_XLATE_RANGE, cycle, {what, " outside ", e.name()});
        continue;
      end
      for (int i = lo; i <= hi; i++) begin
        if (e.elem_clear[i] && !listed(touched, e))
          sb.fail($sformatf("%s: testbench cleared element %0d twice", what, i));
        e.elem_clear[i] = 1'b1;
      end
      touched.push_back(e);
    end

    foreach (touched[i]) begin
      avc_entry e = touched[i];
      while (e.frontier < e.evl && e.elem_clear[e.frontier]) e.frontier++;
      for (int g = 0; g < MAX_GROUPS; g++)
        if (e.frontier_cycle[g] == NEVER && e.group_threshold(g) <= e.frontier)
          e.frontier_cycle[g] = cycle;
      if (e.frontier >= e.evl && e.cleared_cycle == NEVER) e.cleared_cycle = cycle;
    end
  endfunction

  function void apply_completions(int cycle, avc_in_t in);
    for (int fu = 0; fu < NUM_FUS; fu++) begin
      complete_t c = in.cpl[fu];
      avc_entry e;
      int k;
      string what;
      if (in.cpl_valid[fu] !== 1'b1) continue;
      sb.completions++;
      e = by_tag[c.tag];
      what = $sformatf("FU %0d completion tag %0d group %0d field %0d", fu, c.tag, c.group, c.field);
      if (e == null) begin
        illegal(ERR_REPORT_FREE, cycle, {what, " for a free entry"});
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
      e.last_cpl_cycle = cycle;
    end
  endfunction

  function void apply_dispatch(int cycle, avc_in_t in, avc_out_t out, avc_instr presented,
                               bit record_cut);
    avc_entry e;
    vcu_tag_t tag;
    avc_entry producer;
    if (!(in.disp_valid === 1'b1 && out.disp_ready === 1'b1)) return;
    if (by_tag[out.disp_tag] != null && !record_cut)
      sb.fail($sformatf("dispatch given tag %0d, which is in use", out.disp_tag));
    // Copy the tag first: Verilator 5.052 leaves struct fields unmasked in constructor arguments
    tag = out.disp_tag;
    e = new(in.disp, tag, next_seq, cycle);
    next_seq++;
    e.instr = presented;
    if (in.disp.no_stop && in.disp.group_mode == GRP_SINGLE && in.disp.vstart != '0)
      illegal(ERR_REDUCE_VSTART, cycle, {"reduction with vstart not 0: ", e.name()});

    // Live only while the named producer stays in flight
    if (in.disp.chain_valid) begin
      producer = by_tag[in.disp.chain_tag];
      if (producer != null) begin
        e.chain_live = 1'b1;
        e.producer = producer;
      end
    end

    if (horizon_valid && stag_covered(in.disp.stag, horizon)) e.resolved_cycle = cycle + 1;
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

  // Horizon moves forward; covered entries resolve from the next cycle
  function void apply_resolution(int cycle, avc_in_t in);
    if (in.resolve_valid !== 1'b1) return;
    if (horizon_valid && stag_older(in.resolve_stag, horizon))
      sb.fail($sformatf("testbench moved the horizon back from %0d to %0d", horizon, in.resolve_stag));
    horizon_valid = 1'b1;
    horizon = in.resolve_stag;
    foreach (table_q[i])
      if (table_q[i].resolved_cycle == NEVER && stag_covered(table_q[i].disp.stag, horizon))
        table_q[i].resolved_cycle = cycle + 1;
  endfunction
endclass
