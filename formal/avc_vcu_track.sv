// Shadow of the instructions in flight

module avc_vcu_track
  import avc_pkg::*;
// The size parameters shadow the package sizes that give their defaults.
/* verilator lint_off VARHIDDEN */
#(
    parameter int NUM_ENTRIES = avc_pkg::NUM_ENTRIES,
    parameter int VLEN = avc_pkg::VLEN,
    parameter int MAX_GROUPS = avc_pkg::MAX_GROUPS,
    parameter int MAX_ELEMS = avc_pkg::MAX_ELEMS,
    parameter int PROGRESS_BOUND = 8,
    parameter int DRAIN_BOUND = NUM_ENTRIES * PROGRESS_BOUND
)
/* verilator lint_on VARHIDDEN */
(
    input logic i_clk,
    input logic i_rst_n,

    // Ports of the block
    input logic                                    i_disp_valid,
    input dispatch_t                               i_disp,
    input logic                                    o_disp_ready,
    input vcu_tag_t                                o_disp_tag,
    input logic        [    NUM_FUS-1:0]           i_wr_req_valid,
    input write_req_t  [    NUM_FUS-1:0]           i_wr_req,
    input logic        [    NUM_FUS-1:0]           o_wr_grant,
    input logic        [    NUM_FUS-1:0][VL_W-1:0] o_wr_elem_limit,
    input logic        [    NUM_FUS-1:0]           i_cpl_valid,
    input complete_t   [    NUM_FUS-1:0]           i_cpl,
    input logic        [XLATE_PORTS-1:0]           i_xlate_valid,
    input xlate_t      [XLATE_PORTS-1:0]           i_xlate,
    input logic                                    o_ans_event_valid,
    input answer_t                                 o_ans_event,
    input logic                                    o_ret_valid,
    input retire_t                                 o_ret,
    input logic                                    o_kill_valid,
    input logic        [NUM_ENTRIES-1:0]           o_kill_mask,
    input logic                                    o_rel_valid,
    input release_t                                o_rel,
    input logic                                    o_irq_accept_valid,
    input irq_accept_t                             o_irq_accept,
    input logic                                    i_resolve_valid,
    input scalar_tag_t                             i_resolve_stag,
    input logic                                    i_flush_valid,
    input scalar_tag_t                             i_flush_stag,

    // Base of a 64-tag window, for the proofs
    input scalar_tag_t i_window,

    // Table state
    input logic [NUM_ENTRIES-1:0] i_valid,
    input logic [NUM_ENTRIES-1:0] i_resolved,
    input logic [NUM_ENTRIES-1:0] i_cleared,
    input logic [NUM_ENTRIES-1:0] i_settled,
    input logic [ MAX_GROUPS-1:0] i_done_groups[NUM_ENTRIES],
    input logic                   i_drain,

    // Instructions in flight, oldest first
    output logic        [$clog2(NUM_ENTRIES+2)-1:0] o_count,
    output scalar_tag_t                             o_stag [NUM_ENTRIES+1],
    output logic        [          NUM_ENTRIES-1:0] o_live,

    // Reports that name only elements and groups not yet reported
    output logic [XLATE_PORTS-1:0] o_xlate_in_range,
    output logic [XLATE_PORTS-1:0] o_xlate_fresh,
    output logic [    NUM_FUS-1:0] o_req_live,
    output logic [    NUM_FUS-1:0] o_req_fresh,
    output logic [    NUM_FUS-1:0] o_req_own_class,
    output logic [    NUM_FUS-1:0] o_cpl_live,
    output logic [    NUM_FUS-1:0] o_cpl_fresh,

    // Rules of the scalar core
    output logic        o_horizon_valid,
    output scalar_tag_t o_horizon,
    output logic        o_disp_in_order,
    output logic        o_disp_fields,
    output logic        o_tags_in_table,
    output logic        o_stags_in_span,
    output logic        o_stags_in_window,

    // Checks
    output logic o_retire_in_order,
    output logic o_kill_in_order,
    output logic o_room,
    output logic o_release_below_stop,
    output logic o_grant_behind_memory,
    output logic o_flags_match,
    output logic o_drain_window,
    output logic o_idle_progress,
    output logic o_idle_drained
);

  localparam int ENTRY_BITS = $clog2(NUM_ENTRIES);
  localparam int DEPTH = NUM_ENTRIES + 1;
  localparam int COUNT_W = $clog2(NUM_ENTRIES + 2);
  localparam int FIELDS = 2 ** FIELD_W;
  localparam int GROUP_LOG2_E8 = $clog2(VLEN) - 3;
  localparam int AGE_W = $clog2(KILL_DRAIN + 1);
  localparam int IDLE_W = $clog2(DRAIN_BOUND + 1);
  localparam int STALL_W = $clog2(PROGRESS_BOUND + 1);

  typedef logic [ENTRY_BITS-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [MAX_ELEMS-1:0] elems_t;
  typedef logic [MAX_GROUPS-1:0] groups_t;

  typedef struct packed {
    logic [FFLAGS_W-1:0] fflags;
    logic vxsat;
  } flags_t;

  // Per-instruction record, indexed by VCU tag
  typedef struct packed {
    op_class_e op_class;
    logic memory;
    logic load;
    logic [FIELD_W-1:0] nf_m1;
    eew_e eew;
    logic [VSTART_W-1:0] vstart;
    logic [VL_W-1:0] evl;
    elems_t reported;
    elems_t cleared;
    logic fault_seen;
    logic [VL_W-1:0] fault_min;
    groups_t granted;
    groups_t completed;
    flags_t [MAX_GROUPS-1:0] flags;
    logic stop_seen;
    logic [VL_W-1:0] stop;
    logic [VL_W-1:0] released;
  } record_t;

  // Tags past the table size exist only in the reduced build
  function automatic logic in_table(vcu_tag_t tag);
    return 32'(tag) < NUM_ENTRIES;
  endfunction

  // Elements per group as a shift
  function automatic int group_shift(eew_e eew);
    int amount;
    amount = GROUP_LOG2_E8 - int'(eew);
    return (amount < 0) ? 0 : amount;
  endfunction

  // Decode the flat group g * nf + field, with one product for each field count
  function automatic groups_t flat_group(logic [GROUP_W-1:0] group, logic [FIELD_W-1:0] field,
                                         logic [FIELD_W-1:0] nf_m1);
    groups_t onehot;
    onehot = '0;
    for (int nf = 1; nf <= FIELDS; nf++) begin
      for (int flat = 0; flat < MAX_GROUPS; flat++) begin
        if (nf_m1 == FIELD_W'(nf - 1) && field <= nf_m1
            && ((GROUP_W + FIELD_W)'(group) * (GROUP_W + FIELD_W)'(nf) + (GROUP_W + FIELD_W)'(field))
            == (GROUP_W + FIELD_W)'(flat)) begin
          onehot[flat] = 1'b1;
        end
      end
    end
    return onehot;
  endfunction

  // Find the flat groups whose first element is below a stop
  function automatic groups_t below(logic [VL_W-1:0] stop, logic [FIELD_W-1:0] nf_m1, eew_e eew);
    groups_t under;
    under = '0;
    for (int nf = 1; nf <= FIELDS; nf++) begin
      for (int width = 0; width < 4; width++) begin
        for (int flat = 0; flat < MAX_GROUPS; flat++) begin
          if (nf_m1 == FIELD_W'(nf - 1) && eew == eew_e'(width)
              && (VL_W + 1)'((flat / nf) << group_shift(
                  eew_e'(width)
              )) < {1'b0, stop}) begin
            under[flat] = 1'b1;
          end
        end
      end
    end
    return under;
  endfunction

  // Elements in [lo, hi]
  function automatic elems_t elem_span(logic [VL_W-1:0] lo, logic [VL_W-1:0] hi);
    elems_t span;
    for (int j = 0; j < MAX_ELEMS; j++) begin
      span[j] = (VL_W'(j) >= lo) && (VL_W'(j) <= hi);
    end
    return span;
  endfunction

  // Elements in [lo, hi)
  function automatic elems_t elem_range(logic [VL_W:0] lo, logic [VL_W:0] hi);
    elems_t span;
    for (int j = 0; j < MAX_ELEMS; j++) begin
      span[j] = ((VL_W + 1)'(j) >= lo) && ((VL_W + 1)'(j) < hi);
    end
    return span;
  endfunction

  logic alloc;
  count_t count_r;
  vcu_tag_t tag_r[DEPTH];
  scalar_tag_t stag_r[DEPTH];
  record_t record_r[NUM_ENTRIES];
  record_t record_nxt[NUM_ENTRIES];
  record_t update[NUM_ENTRIES];
  logic prev_valid_r;
  vcu_tag_t prev_tag_r;
  record_t prev_r;

  count_t kill_count;
  count_t count_retired;
  count_t count_killed;

  assign alloc = i_disp_valid && o_disp_ready;

  // Find the youngest instance of every tag
  logic [NUM_ENTRIES-1:0] live;
  logic [DEPTH-1:0] held;
  logic [DEPTH-1:0] youngest[NUM_ENTRIES];
  logic [DEPTH-1:0] older[NUM_ENTRIES];

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      held[i] = count_t'(i) < count_r;
    end
    for (int t = 0; t < NUM_ENTRIES; t++) begin
      live[t] = 1'b0;
      youngest[t] = '0;
      older[t] = '0;
      for (int i = DEPTH - 1; i >= 0; i--) begin
        older[t][i] = live[t];
        if (held[i] && tag_r[i] == vcu_tag_t'(t) && !live[t]) begin
          live[t] = 1'b1;
          youngest[t][i] = 1'b1;
        end
      end
    end
  end

  assign o_count = count_r;
  assign o_live  = live;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      o_stag[i] = stag_r[i];
    end
  end

  // Keep the last horizon presented since reset
  logic horizon_valid_r;
  scalar_tag_t horizon_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      horizon_valid_r <= 1'b0;
    end else if (i_resolve_valid) begin
      horizon_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_resolve_valid) horizon_r <= i_resolve_stag;
  end

  assign o_horizon_valid = horizon_valid_r;
  assign o_horizon = horizon_r;

  // Collect every scalar tag that must share one span of 64
  localparam int SPAN_TAGS = DEPTH + 4;
  localparam logic [SCALAR_TAG_W-1:0] HALF = SCALAR_TAG_W'(1) << (SCALAR_TAG_W - 1);

  scalar_tag_t span_tag[SPAN_TAGS];
  logic [SPAN_TAGS-1:0] span_used;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      span_tag[i]  = stag_r[i];
      span_used[i] = held[i];
    end
    span_tag[DEPTH]    = i_disp.stag;
    span_used[DEPTH]   = i_disp_valid;
    span_tag[DEPTH+1]  = i_flush_stag;
    span_used[DEPTH+1] = i_flush_valid;
    span_tag[DEPTH+2]  = i_resolve_stag;
    span_used[DEPTH+2] = i_resolve_valid;
    span_tag[DEPTH+3]  = horizon_r;
    span_used[DEPTH+3] = horizon_valid_r;
  end

  // Find a tag of the set that starts a span holding all of them
  always_comb begin
    o_stags_in_span = span_used == '0;
    for (int s = 0; s < SPAN_TAGS; s++) begin
      logic fits;
      fits = span_used[s];
      for (int t = 0; t < SPAN_TAGS; t++) begin
        if (span_used[t] && SCALAR_TAG_W'(span_tag[t] - span_tag[s]) >= HALF) fits = 1'b0;
      end
      if (fits) o_stags_in_span = 1'b1;
    end
  end

  // Place the same set in the window that the proofs choose
  always_comb begin
    o_stags_in_window = 1'b1;
    for (int t = 0; t < SPAN_TAGS; t++) begin
      if (span_used[t] && SCALAR_TAG_W'(span_tag[t] - i_window) >= HALF) o_stags_in_window = 1'b0;
    end
  end

  // Check a presented dispatch against every instruction that stays in flight
  always_comb begin
    o_disp_in_order = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if ((COUNT_W + 1)'(i) + {1'b0, kill_count} < {1'b0, count_r}
          && !stag_older(stag_r[i], i_disp.stag)) begin
        o_disp_in_order = 1'b0;
      end
    end
  end

  // Check the presented sizes and op class
  assign o_disp_fields = !i_disp_valid || (32'(i_disp.evl) <= MAX_ELEMS
      && 32'(i_disp.vl) <= MAX_ELEMS && 32'(i_disp.op_class) < NUM_FUS);

  // Keep the unused upper tag bits of the reduced build at zero
  always_comb begin
    o_tags_in_table = !(i_disp_valid && i_disp.chain_valid && !in_table(i_disp.chain_tag));
    for (int f = 0; f < NUM_FUS; f++) begin
      if (i_wr_req_valid[f] && !in_table(i_wr_req[f].tag)) o_tags_in_table = 1'b0;
      if (i_cpl_valid[f] && !in_table(i_cpl[f].tag)) o_tags_in_table = 1'b0;
    end
    for (int p = 0; p < XLATE_PORTS; p++) begin
      if (i_xlate_valid[p] && !in_table(i_xlate[p].tag)) o_tags_in_table = 1'b0;
    end
  end

  // Check each translation report against its instruction
  elems_t xlate_span[XLATE_PORTS];

  always_comb begin
    for (int p = 0; p < XLATE_PORTS; p++) begin
      record_t target;
      logic [VL_W-1:0] lo;
      logic [VL_W-1:0] hi;

      target = record_r[index_t'(i_xlate[p].tag)];
      lo = VL_W'(i_xlate[p].lo);
      hi = i_xlate[p].fault ? lo : VL_W'(i_xlate[p].hi);
      xlate_span[p] = elem_span(lo, hi);
      o_xlate_in_range[p] = in_table(i_xlate[p].tag) && live[index_t'(i_xlate[p].tag)] &&
          target.memory && (lo >= VL_W'(target.vstart)) && (hi < target.evl) && (lo <= hi);
      o_xlate_fresh[p] = (xlate_span[p] & target.reported) == '0;
      for (int q = 0; q < p; q++) begin
        if (i_xlate_valid[q] && o_xlate_in_range[q] && (i_xlate[q].tag == i_xlate[p].tag)
            && ((xlate_span[q] & xlate_span[p]) != '0)) begin
          o_xlate_fresh[p] = 1'b0;
        end
      end
    end
  end

  // Check each write request against the granted groups
  always_comb begin
    for (int f = 0; f < NUM_FUS; f++) begin
      record_t target;
      target = record_r[index_t'(i_wr_req[f].tag)];
      o_req_live[f] = in_table(i_wr_req[f].tag) && live[index_t'(i_wr_req[f].tag)];
      o_req_own_class[f] = target.op_class == op_class_e'(f);
      o_req_fresh[f] = (flat_group(i_wr_req[f].group, i_wr_req[f].field, target.nf_m1) &
                        target.granted) == '0;
    end
  end

  // Check each completion report against the granted groups
  groups_t cpl_flat[NUM_FUS];
  logic [NUM_FUS-1:0] cpl_first;

  always_comb begin
    for (int f = 0; f < NUM_FUS; f++) begin
      record_t target;
      target = record_r[index_t'(i_cpl[f].tag)];
      o_cpl_live[f] = in_table(i_cpl[f].tag) && live[index_t'(i_cpl[f].tag)];
      cpl_flat[f] = flat_group(i_cpl[f].group, i_cpl[f].field, target.nf_m1);
      cpl_first[f] = 1'b1;
      for (int q = 0; q < f; q++) begin
        if (i_cpl_valid[q] && (i_cpl[q].tag == i_cpl[f].tag) && (i_cpl[q].group == i_cpl[f].group)
            && (i_cpl[q].field == i_cpl[f].field)) begin
          cpl_first[f] = 1'b0;
        end
      end
      o_cpl_fresh[f] = ((cpl_flat[f] & target.granted & ~target.completed) != '0) && cpl_first[f];
    end
  end

  // Apply this cycle's port events to every record
  always_comb begin
    for (int t = 0; t < NUM_ENTRIES; t++) begin
      update[t] = record_r[t];

      for (int p = 0; p < XLATE_PORTS; p++) begin
        if (i_xlate_valid[p] && o_xlate_in_range[p] && i_xlate[p].tag == vcu_tag_t'(t)) begin
          update[t].reported = update[t].reported | xlate_span[p];
          if (i_xlate[p].fault && o_xlate_fresh[p]) begin
            if (!update[t].fault_seen || VL_W'(i_xlate[p].lo) < update[t].fault_min) begin
              update[t].fault_min = VL_W'(i_xlate[p].lo);
            end
            update[t].fault_seen = 1'b1;
          end else if (!i_xlate[p].fault) begin
            update[t].cleared = update[t].cleared | xlate_span[p];
          end
        end
      end

      for (int f = 0; f < NUM_FUS; f++) begin
        if (o_wr_grant[f] && i_wr_req[f].tag == vcu_tag_t'(t)) begin
          update[t].granted = update[t].granted |
              flat_group(i_wr_req[f].group, i_wr_req[f].field, record_r[t].nf_m1);
        end
      end

      // A report counts once, for a group granted up to this cycle
      for (int f = 0; f < NUM_FUS; f++) begin
        if (i_cpl_valid[f] && i_cpl[f].tag == vcu_tag_t'(t) && cpl_first[f]) begin
          for (int g = 0; g < MAX_GROUPS; g++) begin
            if (cpl_flat[f][g] && update[t].granted[g] && !record_r[t].completed[g]) begin
              update[t].completed[g] = 1'b1;
              update[t].flags[g].fflags = update[t].flags[g].fflags | i_cpl[f].fflags;
              update[t].flags[g].vxsat = update[t].flags[g].vxsat | i_cpl[f].vxsat;
            end
          end
        end
      end

      if (o_ans_event_valid && o_ans_event.tag == vcu_tag_t'(t)) begin
        update[t].stop_seen = 1'b1;
        update[t].stop = (o_ans_event.kind == ANS_TRIM) ? o_ans_event.vl : VL_W'(o_ans_event.vstart);
      end
      if (o_irq_accept_valid && !o_irq_accept.idle && !o_irq_accept.after
          && o_irq_accept.tag == vcu_tag_t'(t)) begin
        update[t].stop_seen = 1'b1;
        update[t].stop = VL_W'(o_irq_accept.vstart);
      end

      if (o_rel_valid && o_rel.tag == vcu_tag_t'(t) && o_rel.limit > update[t].released) begin
        update[t].released = o_rel.limit;
      end
    end
  end

  // Start a record at dispatch
  // Events in the dispatch cycle belong to the tag's previous instruction.
  always_comb begin
    for (int t = 0; t < NUM_ENTRIES; t++) begin
      record_nxt[t] = update[t];
      if (alloc && o_disp_tag == vcu_tag_t'(t)) begin
        record_nxt[t] = '0;
        record_nxt[t].op_class = i_disp.op_class;
        record_nxt[t].memory = (i_disp.op_class == FU_LOAD) || (i_disp.op_class == FU_STORE);
        record_nxt[t].load = i_disp.op_class == FU_LOAD;
        record_nxt[t].nf_m1 = record_nxt[t].memory ? i_disp.nf_m1 : '0;
        record_nxt[t].eew = i_disp.eew;
        record_nxt[t].vstart = i_disp.vstart;
        record_nxt[t].evl = i_disp.evl;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_ENTRIES; t++) begin
      if (!i_rst_n) begin
        record_r[t] <= '0;
      end else begin
        record_r[t] <= record_nxt[t];
      end
    end
  end

  // Keep the record that a dispatch replaces, for the retire record of the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
    end else begin
      prev_valid_r <= alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      prev_tag_r <= o_disp_tag;
      prev_r <= update[index_t'(o_disp_tag)];
    end
  end

  // Step the queue: retire at the front, kill at the back, then dispatch
  always_comb begin
    kill_count = '0;
    if (o_kill_valid) begin
      for (int t = 0; t < NUM_ENTRIES; t++) begin
        kill_count = kill_count + count_t'(o_kill_mask[t]);
      end
    end
    count_retired = count_r - count_t'(o_ret_valid && count_r != '0);
    count_killed  = (kill_count > count_retired) ? '0 : count_retired - kill_count;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_killed + count_t'(alloc && count_killed < count_t'(DEPTH));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (alloc && count_t'(i) == count_killed) begin
        tag_r[i]  <= o_disp_tag;
        stag_r[i] <= i_disp.stag;
      end else if (o_ret_valid && count_r != '0 && i + 1 < DEPTH) begin
        tag_r[i]  <= tag_r[i+1];
        stag_r[i] <= stag_r[i+1];
      end
    end
  end

  // Retire records in dispatch order
  assign o_retire_in_order = !o_ret_valid
      || (count_r != '0 && o_ret.tag == tag_r[0] && o_ret.stag == stag_r[0]);

  // Kill a suffix of the instructions that stay after this cycle's retirement
  logic [NUM_ENTRIES-1:0] suffix_mask;

  always_comb begin
    suffix_mask = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (held[i] && (COUNT_W + 1)'(i) + {1'b0, kill_count} >= {1'b0, count_r}) begin
        suffix_mask[index_t'(tag_r[i])] = 1'b1;
      end
    end
  end

  assign o_kill_in_order = !o_kill_valid
      || (kill_count != '0 && kill_count <= count_retired && o_kill_mask == suffix_mask);

  // Accept no more than the table holds
  assign o_room = !alloc || count_killed < count_t'(DEPTH);

  // Release no element at or past a decided stop or a reported fault
  always_comb begin
    o_release_below_stop = 1'b1;
    for (int t = 0; t < NUM_ENTRIES; t++) begin
      if (live[t] && update[t].stop_seen && update[t].released > update[t].stop) begin
        o_release_below_stop = 1'b0;
      end
      if (live[t] && update[t].fault_seen && update[t].released > update[t].fault_min) begin
        o_release_below_stop = 1'b0;
      end
    end
  end

  // Grant arithmetic and load writes only behind resolved, cleared memory instructions
  logic [NUM_ENTRIES-1:0] translated;

  always_comb begin
    for (int t = 0; t < NUM_ENTRIES; t++) begin
      elems_t needed;
      needed = elem_range((VL_W + 1)'(record_r[t].vstart), (VL_W + 1)'(record_r[t].evl));
      translated[t] = (needed & ~record_r[t].cleared) == '0;
    end
  end

  always_comb begin
    o_grant_behind_memory = 1'b1;
    for (int f = 0; f < NUM_FUS; f++) begin
      if (f != int'(FU_STORE) && o_wr_grant[f]) begin
        vcu_tag_t tag;
        record_t target;
        logic [VL_W-1:0] stop;
        logic [VL_W:0] group_end;
        logic [VL_W:0] limit;
        elems_t needed;

        tag = i_wr_req[f].tag;
        target = record_r[index_t'(tag)];
        if (!in_table(tag) || !live[index_t'(tag)] || !i_resolved[index_t'(tag)]) begin
          o_grant_behind_memory = 1'b0;
        end

        // Every older memory instruction, except one whose retire record is out now
        for (int i = 0; i < DEPTH; i++) begin
          vcu_tag_t ahead;
          ahead = tag_r[i];
          if (older[index_t'(tag)][i] && !(i == 0 && o_ret_valid)
              && record_r[index_t'(ahead)].memory
              && !(i_resolved[index_t'(ahead)] && translated[index_t'(ahead)])) begin
            o_grant_behind_memory = 1'b0;
          end
        end

        // A load group, below the stop, has cleared from vstart up
        if (f == int'(FU_LOAD)) begin
          stop = target.stop_seen ? target.stop : target.evl;
          if (o_ans_event_valid && o_ans_event.tag == tag) begin
            stop = (o_ans_event.kind == ANS_TRIM) ? o_ans_event.vl : VL_W'(o_ans_event.vstart);
          end
          group_end = '0;
          for (int width = 0; width < 4; width++) begin
            if (target.eew == eew_e'(width)) begin
              group_end = ((VL_W + 1)'(i_wr_req[f].group) + (VL_W + 1)'(1)) <<
                  group_shift(eew_e'(width));
            end
          end
          limit  = (group_end < (VL_W + 1)'(stop)) ? group_end : (VL_W + 1)'(stop);
          needed = elem_range((VL_W + 1)'(target.vstart), limit);
          if ((needed & ~target.cleared) != '0) o_grant_behind_memory = 1'b0;
        end
      end
    end
  end

  // Accrue the flags of the completed groups below the stop
  always_comb begin
    record_t target;
    logic [VL_W-1:0] stop;
    groups_t counted;
    flags_t expected;

    target = (prev_valid_r && prev_tag_r == o_ret.tag) ? prev_r : record_r[index_t'(o_ret.tag)];
    stop = (o_ret.outcome == RET_TRIMMED) ? o_ret.vl : VL_W'(o_ret.vstart);
    expected = '0;
    counted = target.completed &
        ((o_ret.outcome == RET_COMPLETE) ? '1 : below(stop, target.nf_m1, target.eew));
    for (int g = 0; g < MAX_GROUPS; g++) begin
      if (counted[g]) expected = expected | target.flags[g];
    end
    o_flags_match = !o_ret_valid ||
        (in_table(o_ret.tag) && o_ret.fflags == expected.fflags && o_ret.vxsat == expected.vxsat);
  end

  // Hold the drain window for KILL_DRAIN cycles from the broadcast
  logic [AGE_W-1:0] kill_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_age_r <= AGE_W'(KILL_DRAIN);
    end else if (o_kill_valid) begin
      kill_age_r <= AGE_W'(1);
    end else if (kill_age_r < AGE_W'(KILL_DRAIN)) begin
      kill_age_r <= kill_age_r + AGE_W'(1);
    end
  end

  assign o_drain_window = i_drain == (o_kill_valid || kill_age_r < AGE_W'(KILL_DRAIN));

  // Empty a table that owes no work within DRAIN_BOUND cycles
  // An entry owes no work once it is resolved, cleared or settled on a fault, and has completed
  // every group.
  logic idle;
  logic [IDLE_W-1:0] idle_r;

  always_comb begin
    idle = !alloc;
    for (int t = 0; t < NUM_ENTRIES; t++) begin
      if (i_valid[t] && !(i_resolved[t] && (i_cleared[t] || i_settled[t]) && (&i_done_groups[t]))) begin
        idle = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !idle) begin
      idle_r <= '0;
    end else if (idle_r < IDLE_W'(DRAIN_BOUND)) begin
      idle_r <= idle_r + IDLE_W'(1);
    end
  end

  assign o_idle_drained = idle_r < IDLE_W'(DRAIN_BOUND) || i_valid == '0;

  // Retire or kill an instruction of such a table within PROGRESS_BOUND cycles
  // Every retire record or kill broadcast removes an instruction and nothing is dispatched, so
  // this bound times the table size is the drain bound.
  logic [STALL_W-1:0] stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !idle || o_ret_valid || o_kill_valid) begin
      stall_r <= '0;
    end else if (stall_r < STALL_W'(PROGRESS_BOUND)) begin
      stall_r <= stall_r + STALL_W'(1);
    end
  end

  assign o_idle_progress = stall_r < STALL_W'(PROGRESS_BOUND) || i_valid == '0;

endmodule
