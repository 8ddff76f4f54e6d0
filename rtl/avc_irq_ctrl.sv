// Interrupt control

module avc_irq_ctrl
  import avc_pkg::VL_W;
  import avc_pkg::VSTART_W;
  import avc_pkg::FIELD_W;
  import avc_pkg::TAG_W;
  import avc_pkg::FU_LOAD;
  import avc_pkg::FU_STORE;
  import avc_pkg::vcu_tag_t;
  import avc_pkg::entry_t;
  import avc_pkg::irq_accept_t;
#(
    parameter int NUM_ENTRIES = avc_pkg::NUM_ENTRIES,
    parameter int VLEN = avc_pkg::VLEN,
    parameter int MAX_GROUPS = avc_pkg::MAX_GROUPS,
    // verilator lint_off UNUSEDPARAM
    // The element count is not used here, and stays for the common unit parameter set.
    parameter int MAX_ELEMS = avc_pkg::MAX_ELEMS
    // verilator lint_on UNUSEDPARAM
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Scalar core
    input  logic        i_irq_pending,
    output logic        o_accept_valid,
    output irq_accept_t o_accept,

    // Table state
    input logic [NUM_ENTRIES-1:0] i_valid,
    input logic [NUM_ENTRIES-1:0] i_resolved,
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields that choose the point and the stop are read.
    input entry_t i_entry[NUM_ENTRIES],
    // verilator lint_on UNUSEDSIGNAL
    input vcu_tag_t i_head,
    input logic i_reserved_valid,
    input logic i_alloc,
    input logic i_retire,

    // Events, stops and kills
    input logic [NUM_ENTRIES-1:0] i_decided,
    input logic [VL_W-1:0] i_stop[NUM_ENTRIES],
    input logic i_decide_valid,
    input logic [NUM_ENTRIES-1:0] i_kill_mask,

    // Writes so far
    input logic [MAX_GROUPS-1:0] i_granted_groups[NUM_ENTRIES],
    input logic [VL_W-1:0] i_release_limit[NUM_ENTRIES],
    input logic [NUM_ENTRIES-1:0] i_released,
    input logic [NUM_ENTRIES-1:0] i_wrote,

    // Hold, kill and stop mark
    output logic o_hold,
    output logic o_release_hold,
    output logic o_point_valid,
    output logic [NUM_ENTRIES-1:0] o_point_mask,
    output logic o_stop_valid,
    output vcu_tag_t o_stop_tag,
    output logic [VL_W-1:0] o_stop
);

  localparam int ENTRY_BITS = $clog2(NUM_ENTRIES);
  localparam int FIELDS = 2 ** FIELD_W;
  localparam int GROUP_INDEX_W = $clog2(MAX_GROUPS);
  localparam int GROUP_BYTES_LOG2 = $clog2(VLEN / 8);

  typedef logic [ENTRY_BITS-1:0] index_t;

  typedef enum logic [1:0] {
    PHASE_IDLE   = 2'd0,
    PHASE_HOLD1  = 2'd1,
    PHASE_HOLD2  = 2'd2,
    PHASE_ACCEPT = 2'd3
  } phase_e;

  if (NUM_ENTRIES != 2 ** ENTRY_BITS || NUM_ENTRIES > 2 ** TAG_W) begin : g_bad_entries
    $error("NUM_ENTRIES must be a power of two that fits vcu_tag_t");
  end

  // Find the youngest marked entry
  // Entries at or above the head are older than those below it, so suffix ORs
  // over the two parts replace a rotate by the head. An entry is the youngest
  // when nothing later in its own part is marked, and, at or above the head,
  // nothing below the head either.
  function automatic index_t youngest_of(logic [NUM_ENTRIES-1:0] marked, index_t head);
    logic [NUM_ENTRIES-1:0] from_head;
    logic [NUM_ENTRIES-1:0] upper;
    logic [NUM_ENTRIES-1:0] lower;
    logic [NUM_ENTRIES-1:0] upper_from;
    logic [NUM_ENTRIES-1:0] lower_from;
    index_t index;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      from_head[e] = index_t'(e) >= head;
    end
    upper = marked & from_head;
    lower = marked & ~from_head;
    upper_from = upper;
    lower_from = lower;
    for (int span = 1; span < NUM_ENTRIES; span = span * 2) begin
      upper_from = upper_from | (upper_from >> span);
      lower_from = lower_from | (lower_from >> span);
    end
    index = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic upper_later;
      logic lower_later;
      logic top;
      upper_later = (e == NUM_ENTRIES - 1) ? 1'b0 : upper_from[e+1];
      lower_later = (e == NUM_ENTRIES - 1) ? 1'b0 : lower_from[e+1];
      top = from_head[e] ? (upper[e] && !upper_later && !lower_from[0]) : (lower[e] && !lower_later);
      index = index | ({ENTRY_BITS{top}} & index_t'(e));
    end
    return index;
  endfunction

  // Count the element groups up to the highest one that is set
  function automatic logic [GROUP_INDEX_W:0] groups_through(logic [MAX_GROUPS-1:0] groups);
    logic [GROUP_INDEX_W:0] count;
    count = '0;
    for (int g = 0; g < MAX_GROUPS; g++) begin
      if (groups[g]) count = (GROUP_INDEX_W + 1)'(g + 1);
    end
    return count;
  endfunction

  // Control state
  phase_e phase_r;
  phase_e phase_nxt;
  logic   armed_r;
  logic   armed_nxt;
  logic   hold_r;
  logic   accept_r;
  logic   decided_any;
  logic   may_start;
  logic   start;
  logic   cancel;

  // Look for an event that is outstanding now
  // A decided valid entry has an event that has not yet retired or been
  // killed, or was stopped by an earlier accept. The reserved slot holds only
  // decided entries.
  assign decided_any = (|(i_valid & i_decided)) || i_reserved_valid;

  // Progress and the accept payload
  logic retired_r;
  logic head_wrote_r;
  index_t wrote_index_r;
  logic head_marked;
  logic head_wrote;
  logic table_empty;
  logic head_plain;
  logic force_head;
  logic progress;
  irq_accept_t accept_payload_r;

  // Entries that have written, from the point search below
  // A grant to the store unit needs no resolution, so the store unit alone can
  // write an unresolved entry of another class. Only resolved entries count,
  // so that no flush can remove the chosen point before the accept.
  logic [NUM_ENTRIES-1:0] written;
  logic [NUM_ENTRIES-1:0] written_resolved;
  index_t head_index;

  assign head_index = i_head[ENTRY_BITS-1:0];
  assign written_resolved = written & i_resolved;
  assign table_empty = !(|i_valid);

  // Check that the oldest entry gets somewhere before it can be killed again
  // An accept kills an unwritten head only when an entry has retired since the
  // last accept that was not idle. Without one, a resolved arithmetic head
  // cannot trap, so the point goes after it and it completes, and a memory
  // head must write first. A write by a younger entry does not count, because
  // back-to-back requests would then block the head's store release for good.
  // An empty table may start only when nothing is dispatched into it, because
  // that instruction would be the head that the accept kills. The write mark
  // keeps the head index it was set for and reads as clear once the head has
  // moved, because a decided head can move into the reserved slot without
  // retiring.
  assign head_plain = i_valid[head_index] && i_resolved[head_index] &&
      (i_entry[head_index].op_class != FU_LOAD) && (i_entry[head_index].op_class != FU_STORE);
  assign force_head = !retired_r && head_plain;
  assign head_marked = head_wrote_r && (wrote_index_r == head_index);
  assign head_wrote = (head_marked || i_wrote[head_index]) && i_resolved[head_index];
  assign progress = retired_r || head_wrote || head_plain;

  // A trap or trim decided in the start cycle stops the start, and one in a
  // hold cycle cancels the request, so no decision ever waits for it
  assign may_start = i_irq_pending && armed_r && (phase_r == PHASE_IDLE) && !decided_any &&
      (progress || table_empty);
  assign start = may_start && !i_decide_valid && (progress || !i_alloc);
  assign cancel = i_decide_valid;

  // Step the request
  always_comb begin
    case (phase_r)
      PHASE_IDLE:   phase_nxt = start ? PHASE_HOLD1 : PHASE_IDLE;
      PHASE_HOLD1:  phase_nxt = cancel ? PHASE_IDLE : PHASE_HOLD2;
      PHASE_HOLD2:  phase_nxt = cancel ? PHASE_IDLE : PHASE_ACCEPT;
      PHASE_ACCEPT: phase_nxt = PHASE_IDLE;
    endcase
  end

  assign armed_nxt = !i_irq_pending || (armed_r && (phase_r != PHASE_ACCEPT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= PHASE_IDLE;
      armed_r   <= 1'b1;
      hold_r    <= 1'b0;
      accept_r  <= 1'b0;
      retired_r <= 1'b1;
      head_wrote_r <= 1'b0;
      wrote_index_r <= '0;
    end else begin
      phase_r <= phase_nxt;
      armed_r <= armed_nxt;
      hold_r <= phase_nxt != PHASE_IDLE;
      accept_r <= phase_nxt == PHASE_ACCEPT;
      retired_r <= !(accept_r && !accept_payload_r.idle) && (retired_r || i_retire);
      head_wrote_r <= !(accept_r && !accept_payload_r.idle) && i_valid[head_index] &&
          (head_marked || i_wrote[head_index]);
      wrote_index_r <= head_index;
    end
  end

  // Mark the entries that have written
  // A store has written once its release limit passed vstart. Store data in
  // the store buffer changes no architectural state, so its grants do not count.
  logic [NUM_ENTRIES-1:0] candidates;
  index_t youngest;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (i_entry[e].op_class == FU_STORE) begin
        written[e] = i_valid[e] && i_released[e];
      end else begin
        written[e] = i_valid[e] && (i_granted_groups[e] != '0);
      end
    end
  end

  // Count a head that must complete as written, with nothing granted
  always_comb begin
    candidates = written_resolved;
    candidates[head_index] = candidates[head_index] || force_head;
  end

  assign youngest = youngest_of(candidates, head_index);

  // Register the point in the first hold cycle
  // The point is the youngest candidate, or the head when there is none. With
  // no written entry a candidate can only be the forced head.
  logic   choose_gclk;
  index_t point_index_r;
  logic   found_r;
  logic   forced_r;

  avc_clock_gate #(
      .FLOPS(ENTRY_BITS + 2)
  ) u_choose_gate (
      .i_clk    (i_clk),
      .i_enable (phase_r == PHASE_HOLD1),
      .i_test_en(i_test_en),
      .o_gclk   (choose_gclk)
  );

  always_ff @(posedge choose_gclk) begin
    point_index_r <= (|candidates) ? youngest : head_index;
    found_r <= |candidates;
    forced_r <= !(|written_resolved);
  end

  // Read the entry at the point
  // Evl and vstart are taken from other units so that the op table need not
  // store them, which keeps load off the dispatch port. No entry is decided
  // here, so its stop is still evl. Every release limit starts at vstart and
  // moves only when a store writes, so when nothing has written the head's
  // limit is its vstart.
  entry_t chosen;
  logic [MAX_GROUPS-1:0] chosen_granted;
  logic [VL_W-1:0] chosen_release;
  logic [VL_W-1:0] chosen_evl;

  always_comb begin
    chosen = '0;
    chosen_granted = '0;
    chosen_release = '0;
    chosen_evl = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic hit;
      hit = point_index_r == index_t'(e);
      chosen = chosen | ({$bits(entry_t) {hit}} & i_entry[e]);
      chosen_granted = chosen_granted | ({MAX_GROUPS{hit}} & i_granted_groups[e]);
      chosen_release = chosen_release | ({VL_W{hit}} & i_release_limit[e]);
      chosen_evl = chosen_evl | ({VL_W{hit}} & i_stop[e]);
    end
  end

  // Fold the granted groups to element groups
  // Segment group g * nf + field belongs to element group g, so any field
  // counts for its element group.
  logic [MAX_GROUPS-1:0] elem_granted;

  always_comb begin
    elem_granted = '0;
    for (int nf = 1; nf <= FIELDS; nf++) begin
      if (chosen.nf_m1 == FIELD_W'(nf - 1)) begin
        for (int g = 0; g < MAX_GROUPS; g++) begin
          for (int field = 0; field < nf; field++) begin
            if (g * nf + field < MAX_GROUPS) begin
              elem_granted[g] = elem_granted[g] | chosen_granted[g*nf+field];
            end
          end
        end
      end
    end
  end

  // Find the stop of the chosen entry
  // A forced head has nothing granted and never stops, so the accept goes
  // after it.
  logic chosen_memory;
  logic chosen_store;
  logic [MAX_GROUPS-1:0] chosen_groups;
  logic many_groups;
  logic can_stop;
  int shift;
  logic [VL_W-1:0] group_end;
  logic [VL_W-1:0] stop_point;
  logic stops;

  always_comb begin
    chosen_store = chosen.op_class == FU_STORE;
    chosen_memory = chosen_store || (chosen.op_class == FU_LOAD);
    chosen_groups = chosen.elem_group_mask[MAX_GROUPS-1:0];
    many_groups = (chosen_groups & (chosen_groups - 1'b1)) != '0;
    can_stop = chosen_memory || (!chosen.no_stop && many_groups);
    shift = GROUP_BYTES_LOG2 - int'(chosen.eew);
    if (shift < 0) shift = 0;
    group_end = VL_W'(groups_through(elem_granted)) << shift;
    stop_point = chosen_store ? chosen_release : group_end;
    stops = found_r && !forced_r && can_stop && (stop_point < chosen_evl);
  end

  // Build the accept
  // A flush in a hold cycle never removes a candidate, which is resolved,
  // but it can empty the table under an unwritten head, and the accept is then
  // idle.
  irq_accept_t accept_nxt;
  logic empty_left;

  assign empty_left = !(|(i_valid & ~i_kill_mask));

  always_comb begin
    accept_nxt = '0;
    if (found_r) begin
      accept_nxt.stag   = chosen.stag;
      accept_nxt.tag    = vcu_tag_t'(point_index_r);
      accept_nxt.after  = !stops;
      accept_nxt.vstart = stops ? stop_point[VSTART_W-1:0] : '0;
    end else if (!empty_left) begin
      accept_nxt.stag   = chosen.stag;
      accept_nxt.tag    = vcu_tag_t'(point_index_r);
      accept_nxt.vstart = chosen_release[VSTART_W-1:0];
    end else begin
      accept_nxt.idle = 1'b1;
    end
  end

  // Mark the entries that the accept kills
  // Only a flush can change the table between the hold cycles and the accept,
  // and it only removes entries, so the mask is built here and the squash unit
  // keeps the bits that are still valid. With no candidate the point is the
  // head, and every valid entry goes.
  logic [NUM_ENTRIES-1:0] point_mask;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      point_mask[e] = i_valid[e] && !i_kill_mask[e] &&
          (!found_r || ((index_t'(e) - head_index) > (point_index_r - head_index)));
    end
  end

  // Register the accept in the second hold cycle
  logic accept_gclk;
  logic [NUM_ENTRIES-1:0] point_mask_r;
  logic stop_mark_r;
  logic [VL_W-1:0] stop_r;

  avc_clock_gate #(
      .FLOPS($bits(irq_accept_t) + NUM_ENTRIES + VL_W + 1)
  ) u_accept_gate (
      .i_clk    (i_clk),
      .i_enable (phase_r == PHASE_HOLD2),
      .i_test_en(i_test_en),
      .o_gclk   (accept_gclk)
  );

  always_ff @(posedge accept_gclk) begin
    accept_payload_r <= accept_nxt;
    point_mask_r <= point_mask;
    stop_mark_r <= stops;
    stop_r <= stop_point;
  end

  // Drive outputs
  // A release picked in the start cycle would reach the port in the first
  // hold cycle, so releases are held one cycle ahead of the rest. That hold
  // leaves out the decision of the cycle to keep off its path, so a decision
  // that stops the start only delays releases by one cycle.
  assign o_hold = hold_r;
  assign o_release_hold = hold_r || may_start;
  assign o_accept_valid = accept_r;
  assign o_accept = accept_payload_r;
  assign o_point_valid = accept_r;
  assign o_point_mask = point_mask_r;
  assign o_stop_valid = accept_r && stop_mark_r;
  assign o_stop_tag = vcu_tag_t'(point_index_r);
  assign o_stop = stop_r;

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Phase, armed, hold, accept, the retirement flag, the head write flag and its index
  localparam int UNGATED_FLOPS = 7 + ENTRY_BITS;

  int unsigned total_flops;
  int unsigned enabled_flops;

  assign total_flops   = UNGATED_FLOPS + u_choose_gate.total_flops + u_accept_gate.total_flops;
  assign enabled_flops = UNGATED_FLOPS + u_choose_gate.enabled_flops + u_accept_gate.enabled_flops;
`endif

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_ENTRIES-1:0] stop_hit;
  logic [NUM_ENTRIES-1:0] stop_inside;
  logic [NUM_ENTRIES-1:0] younger_written;
  logic [NUM_ENTRIES-1:0] written_model;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      stop_hit[e] = o_stop_valid && (point_index_r == index_t'(e));
      stop_inside[e] = i_valid[e] && !i_decided[e] && (o_stop < i_entry[e].evl) &&
          (o_stop > VL_W'(i_entry[e].vstart));
      younger_written[e] = written[e] && ((index_t'(e) - head_index) > (youngest - head_index));
      written_model[e] = i_valid[e] && ((i_entry[e].op_class == FU_STORE) ?
          (i_release_limit[e] > VL_W'(i_entry[e].vstart)) : (i_granted_groups[e] != '0));
    end
  end

  a_hold_matches_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r == (phase_r != PHASE_IDLE));

  a_accept_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_r |=> !accept_r);

  a_accept_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_r |-> $past(
      start, 3
  ) && $past(
      armed_r, 3
  ));

  a_start_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> armed_r && !decided_any && !i_decide_valid);

  a_not_armed_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_r && i_irq_pending |=> !armed_r);

  a_written_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) written == written_model);

  a_youngest_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == PHASE_HOLD1 && (|written) |-> written[youngest] && younger_written == '0);

  a_evl_undecided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == PHASE_HOLD2 && found_r |-> chosen_evl == i_entry[point_index_r].evl);

  a_head_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == PHASE_HOLD2 && !found_r && !empty_left |-> point_index_r == head_index &&
      chosen_release == VL_W'(i_entry[head_index].vstart));

  // Nothing retires or dispatches between the choice and the accept, and a
  // flush only removes entries
  a_table_shrinks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == PHASE_HOLD2 || phase_r == PHASE_ACCEPT |-> (i_valid & ~$past(
      i_valid
  )) == '0 && $stable(
      i_head
  ));

  a_decision_cancels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (phase_r == PHASE_HOLD1 || phase_r == PHASE_HOLD2) && i_decide_valid |=>
      phase_r == PHASE_IDLE && !accept_r);

  a_flush_keeps_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (phase_r == PHASE_HOLD2 || phase_r == PHASE_ACCEPT) && found_r |-> i_valid[point_index_r]);

  // An unwritten head is killed only after a retirement since the last accept
  a_head_kill_after_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_accept_valid && !o_accept.idle && !found_r |-> retired_r);

  // A head write flag without a retirement means the head has written
  a_head_wrote :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_marked && i_valid[head_index] && !retired_r |-> written[head_index]);

  a_stop_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stop_hit & ~stop_inside) == '0);

  a_point_mask_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_point_valid |-> (o_point_mask & ~i_valid) == '0);

  a_stop_survives :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stop_valid |-> (stop_hit & o_point_mask) == '0);

  a_accept_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_hold, o_release_hold, o_accept_valid, o_point_valid, o_stop_valid}
  ) && (!o_accept_valid || !$isunknown(
      {o_accept, o_point_mask}
  )) && (!o_stop_valid || !$isunknown(
      {o_stop_tag, o_stop}
  )));
`endif

endmodule
