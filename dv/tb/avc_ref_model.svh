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
