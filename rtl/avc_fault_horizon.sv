// Fault horizon

module avc_fault_horizon
  import avc_pkg::VL_W;
  import avc_pkg::VSTART_W;
  import avc_pkg::CAUSE_W;
  import avc_pkg::TVAL_W;
  import avc_pkg::MEM_FOF;
  import avc_pkg::ANS_NONE;
  import avc_pkg::ANS_TRAP;
  import avc_pkg::ANS_TRIM;
  import avc_pkg::ANS_INTR;
  import avc_pkg::answer_kind_e;
  import avc_pkg::vcu_tag_t;
  import avc_pkg::scalar_tag_t;
  import avc_pkg::entry_t;
  import avc_pkg::answer_t;
#(
    parameter int NUM_ENTRIES = avc_pkg::NUM_ENTRIES,
    // verilator lint_off UNUSEDPARAM
    // Group and element sizes are not used here, and stay for the common unit parameter set.
    parameter int VLEN = avc_pkg::VLEN,
    parameter int MAX_GROUPS = avc_pkg::MAX_GROUPS,
    parameter int MAX_ELEMS = avc_pkg::MAX_ELEMS
    // verilator lint_on UNUSEDPARAM
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Allocation
    input logic     i_alloc,
    input vcu_tag_t i_alloc_tag,
    // verilator lint_off UNUSEDSIGNAL
    // Only evl is read, to start the stop point.
    input entry_t   i_alloc_entry,
    // verilator lint_on UNUSEDSIGNAL

    // Table state
    input logic [NUM_ENTRIES-1:0] i_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the scalar tag, memory mode and vl are read.
    input entry_t i_entry[NUM_ENTRIES],
    // verilator lint_on UNUSEDSIGNAL
    input vcu_tag_t i_head,
    input logic [NUM_ENTRIES-1:0] i_kill_mask,
    input logic i_reserved_valid,
    input vcu_tag_t i_reserved_tag,

    // Translation state
    input logic [NUM_ENTRIES-1:0] i_cleared,
    input logic [NUM_ENTRIES-1:0] i_settled,
    input logic [VL_W-1:0] i_fault_elem[NUM_ENTRIES],
    input logic [CAUSE_W-1:0] i_fault_cause[NUM_ENTRIES],
    input logic [TVAL_W-1:0] i_fault_tval[NUM_ENTRIES],

    // Interrupt accept and stop mark
    input logic                i_irq_accept,
    input logic                i_irq_stop_valid,
    input vcu_tag_t            i_irq_stop_tag,
    input logic     [VL_W-1:0] i_irq_stop,

    // Decision for the squash unit
    output logic     o_decide_valid,
    output vcu_tag_t o_decide_tag,

    // Entry state
    output logic [NUM_ENTRIES-1:0] o_answered,
    output logic [NUM_ENTRIES-1:0] o_decided,
    output answer_kind_e o_decided_kind[NUM_ENTRIES],
    output logic [VL_W-1:0] o_stop[NUM_ENTRIES],

    // Answers
    output logic o_ans_valid,
    output scalar_tag_t o_ans_stag,
    output logic o_ans_event_valid,
    output answer_t o_ans_event
);

  // Find the entries that are set together with every older entry
  // Linear prefix ANDs over the entries at or above the head and over all
  // entries replace the rotate by head, so the depth stays at log2(N) levels.
  function automatic logic [NUM_ENTRIES-1:0] all_through(logic [NUM_ENTRIES-1:0] ok,
                                                         vcu_tag_t head);
    logic [NUM_ENTRIES-1:0] from_head;
    logic [NUM_ENTRIES-1:0] upper;
    logic [NUM_ENTRIES-1:0] upper_prefix;
    logic [NUM_ENTRIES-1:0] all_prefix;
    logic [NUM_ENTRIES-1:0] through;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      from_head[e] = vcu_tag_t'(e) >= head;
    end
    upper = ok | ~from_head;
    upper_prefix = upper;
    all_prefix = ok;
    for (int span = 1; span < NUM_ENTRIES; span = span * 2) begin
      upper_prefix = upper_prefix & ((upper_prefix << span) | NUM_ENTRIES'((1 << span) - 1));
      all_prefix   = all_prefix & ((all_prefix << span) | NUM_ENTRIES'((1 << span) - 1));
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      through[e] = from_head[e] ? upper_prefix[e] : (upper_prefix[NUM_ENTRIES-1] && all_prefix[e]);
    end
    return through;
  endfunction

  // Entry decode
  logic [NUM_ENTRIES-1:0] alloc_hit;
  logic [NUM_ENTRIES-1:0] head_hit;
  logic [NUM_ENTRIES-1:0] reserved_hit;
  logic [NUM_ENTRIES-1:0] irq_stop_hit;
  logic [NUM_ENTRIES-1:0] table_valid;
  logic [NUM_ENTRIES-1:0] trim;

  // Answer prefix
  logic [NUM_ENTRIES-1:0] ready;
  logic [NUM_ENTRIES-1:0] prefix;
  logic [NUM_ENTRIES-1:0] older_ready;
  logic [NUM_ENTRIES-1:0] kept;
  logic [NUM_ENTRIES-1:0] newly_answered;
  logic [NUM_ENTRIES-1:0] youngest;
  scalar_tag_t horizon_nxt;
  logic [NUM_ENTRIES-1:0] answered_r;
  logic ans_valid_r;
  scalar_tag_t ans_stag_r;

  // Decision
  logic [NUM_ENTRIES-1:0] candidate;
  logic [NUM_ENTRIES-1:0] decide_hit;
  logic decide_valid;
  vcu_tag_t decide_tag;
  logic decide_killed;
  answer_t event_nxt;
  logic [NUM_ENTRIES-1:0] decided_r;
  logic [NUM_ENTRIES-1:0] stop_enable;
  logic event_valid_r;
  answer_t event_r;

  // Decode the entries
  // The reserved entry has left the table and is answered already, so it is
  // kept out of the age order, where its slot would read as the youngest.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      alloc_hit[e] = i_alloc && (i_alloc_tag == vcu_tag_t'(e));
      head_hit[e] = i_head == vcu_tag_t'(e);
      reserved_hit[e] = i_reserved_valid && (i_reserved_tag == vcu_tag_t'(e));
      irq_stop_hit[e] = i_irq_stop_valid && (i_irq_stop_tag == vcu_tag_t'(e));
      trim[e] = (i_entry[e].mem_mode == MEM_FOF) && (i_fault_elem[e] != '0);
    end
    table_valid = i_valid & ~reserved_hit;
  end

  // Extend the answered prefix from the head
  // The prefix is built without the kill mask, because the kill depends on
  // this cycle's decision. A kill is a suffix in age order, so masking it
  // afterwards still leaves a prefix, and the horizon never names a removed
  // instruction. An entry stopped by an interrupt is answered by the accept,
  // so it is taken out as well and the horizon never names it.
  always_comb begin
    ready  = table_valid & (answered_r | i_cleared);
    prefix = all_through(ready, i_head);
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      older_ready[e] = head_hit[e] || prefix[(e+NUM_ENTRIES-1)%NUM_ENTRIES];
    end
    kept = prefix & ~i_kill_mask & ~irq_stop_hit;
    newly_answered = kept & ~answered_r;
  end

  // Find the youngest answered entry
  always_comb begin
    horizon_nxt = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      youngest[e] = kept[e] && (!kept[(e+1)%NUM_ENTRIES] || head_hit[(e+1)%NUM_ENTRIES]);
      horizon_nxt = horizon_nxt | ({$bits(scalar_tag_t) {youngest[e]}} & i_entry[e].stag);
    end
  end

  // Decide the oldest unanswered entry when its fault has settled
  // Every candidate blocks the prefix, so at most one has only answered or
  // cleared entries before it. Nothing is decided in an interrupt accept
  // cycle, where every candidate is killed or stopped below its fault.
  always_comb begin
    candidate = table_valid & i_settled & ~i_cleared & ~answered_r & ~{NUM_ENTRIES{i_irq_accept}};
    decide_hit = candidate & older_ready;
    decide_valid = |decide_hit;
    decide_tag = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      decide_tag = decide_tag | ({$bits(vcu_tag_t) {decide_hit[e]}} & vcu_tag_t'(e));
    end
    decide_killed = |(decide_hit & i_kill_mask);
  end

  assign o_decide_valid = decide_valid;
  assign o_decide_tag   = decide_tag;

  // Select the event fields
  always_comb begin
    logic is_trim;
    logic [VL_W-1:0] fault_elem;
    logic [CAUSE_W-1:0] cause;
    logic [TVAL_W-1:0] tval;
    logic [VL_W-1:0] vl;
    scalar_tag_t stag;

    is_trim = 1'b0;
    fault_elem = '0;
    cause = '0;
    tval = '0;
    vl = '0;
    stag = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      is_trim = is_trim | (decide_hit[e] & trim[e]);
      fault_elem = fault_elem | ({VL_W{decide_hit[e]}} & i_fault_elem[e]);
      cause = cause | ({CAUSE_W{decide_hit[e]}} & i_fault_cause[e]);
      tval = tval | ({TVAL_W{decide_hit[e]}} & i_fault_tval[e]);
      vl = vl | ({VL_W{decide_hit[e]}} & i_entry[e].vl);
      stag = stag | ({$bits(scalar_tag_t) {decide_hit[e]}} & i_entry[e].stag);
    end

    event_nxt.kind = is_trim ? ANS_TRIM : ANS_TRAP;
    event_nxt.stag = stag;
    event_nxt.tag = decide_tag;
    event_nxt.cause = is_trim ? '0 : cause;
    event_nxt.tval = is_trim ? '0 : tval;
    event_nxt.vstart = is_trim ? '0 : fault_elem[VSTART_W-1:0];
    event_nxt.vl = is_trim ? fault_elem : vl;
  end

  // Update the answered and decided bits
  // Both are cleared by a kill, so a decision suppressed by an older flush
  // leaves no trace, and by a new dispatch into the slot. The bank runs in
  // reset, and otherwise only when an entry is answered, decided, killed or
  // dispatched.
  logic [NUM_ENTRIES-1:0] answered_nxt;
  logic [NUM_ENTRIES-1:0] decided_nxt;
  logic answer_enable;
  logic answer_gclk;

  assign answered_nxt = (answered_r | prefix | decide_hit | irq_stop_hit) & ~i_kill_mask & ~alloc_hit;
  assign decided_nxt = (decided_r | decide_hit | irq_stop_hit) & ~i_kill_mask & ~alloc_hit;
  assign answer_enable = !i_rst_n || (|newly_answered) || decide_valid || (|i_kill_mask) || i_alloc
      || i_irq_stop_valid;

  avc_clock_gate #(
      .FLOPS(2 * NUM_ENTRIES)
  ) u_answer_gate (
      .i_clk    (i_clk),
      .i_enable (answer_enable),
      .i_test_en(i_test_en),
      .o_gclk   (answer_gclk)
  );

  always_ff @(posedge answer_gclk) begin
    if (!i_rst_n) begin
      answered_r <= '0;
      decided_r  <= '0;
    end else begin
      answered_r <= answered_nxt;
      decided_r  <= decided_nxt;
    end
  end

  assign o_answered  = answered_r;
  assign o_decided   = decided_r;

  // Store the stop point and the decision kind
  // The stop starts at evl and drops to f at the decision, or to the
  // interrupt's stop at an accept. A decision never meets an accept, and an
  // accept never stops an entry that is being dispatched, so the stop mark
  // alone picks the interrupt's value and adds no load to the dispatch.
  assign stop_enable = alloc_hit | decide_hit | irq_stop_hit;

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_stop
    logic gclk;
    logic [VL_W-1:0] stop;
    logic stop_trim;
    logic stop_intr;

    avc_clock_gate #(
        .FLOPS(VL_W + 2)
    ) u_stop_gate (
        .i_clk    (i_clk),
        .i_enable (stop_enable[e]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    always_ff @(posedge gclk) begin
      if (alloc_hit[e]) begin
        stop <= i_alloc_entry.evl;
        stop_trim <= 1'b0;
      end else begin
        stop <= i_irq_stop_valid ? i_irq_stop : i_fault_elem[e];
        stop_trim <= !i_irq_stop_valid && trim[e];
      end
      stop_intr <= irq_stop_hit[e];
    end

    assign o_stop[e] = stop;
    assign o_decided_kind[e] = !decided_r[e] ? ANS_NONE : stop_intr ? ANS_INTR :
        stop_trim ? ANS_TRIM : ANS_TRAP;
  end

  // Register the horizon when it moves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ans_valid_r <= 1'b0;
    end else begin
      ans_valid_r <= |newly_answered;
    end
  end

  logic stag_gclk;

  avc_clock_gate #(
      .FLOPS($bits(scalar_tag_t))
  ) u_stag_gate (
      .i_clk    (i_clk),
      .i_enable (|newly_answered),
      .i_test_en(i_test_en),
      .o_gclk   (stag_gclk)
  );

  always_ff @(posedge stag_gclk) begin
    ans_stag_r <= horizon_nxt;
  end

  assign o_ans_valid = ans_valid_r;
  assign o_ans_stag  = ans_stag_r;

  // Register the event
  // The fields load on every decision and the valid bit drops a suppressed one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= decide_valid && !decide_killed;
    end
  end

  logic event_gclk;

  // The kind is trap or trim, whose two bits are always complements, so
  // synthesis keeps one flop for it.
  avc_clock_gate #(
      .FLOPS($bits(answer_t) - 1)
  ) u_event_gate (
      .i_clk    (i_clk),
      .i_enable (decide_valid),
      .i_test_en(i_test_en),
      .o_gclk   (event_gclk)
  );

  always_ff @(posedge event_gclk) begin
    event_r <= event_nxt;
  end

  assign o_ans_event_valid = event_valid_r;
  assign o_ans_event = event_r;

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Answer and event valids
  localparam int UNGATED_FLOPS = 2;

  int unsigned total_flops;
  int unsigned enabled_flops;
  int unsigned entry_total[NUM_ENTRIES];
  int unsigned entry_enabled[NUM_ENTRIES];

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_entry_count
    assign entry_total[e]   = gen_stop[e].u_stop_gate.total_flops;
    assign entry_enabled[e] = gen_stop[e].u_stop_gate.enabled_flops;
  end

  always_comb begin
    total_flops = UNGATED_FLOPS + u_answer_gate.total_flops + u_stag_gate.total_flops +
        u_event_gate.total_flops;
    enabled_flops = UNGATED_FLOPS + u_answer_gate.enabled_flops + u_stag_gate.enabled_flops +
        u_event_gate.enabled_flops;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      total_flops += entry_total[e];
      enabled_flops += entry_enabled[e];
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_ENTRIES-1:0] oldest_open;

  // Find the oldest unanswered table entry by a walk from the head
  always_comb begin
    logic found;
    found = 1'b0;
    oldest_open = '0;
    for (int step = 0; step < NUM_ENTRIES; step++) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if ((int'(i_head) + step) % NUM_ENTRIES == e && !found && table_valid[e] && !answered_r[e] &&
            !i_cleared[e]) begin
          oldest_open[e] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_answered, o_decided, o_ans_valid, o_ans_event_valid, o_decide_valid}
  ) && (!o_ans_valid || !$isunknown(
      o_ans_stag
  )) && (!o_ans_event_valid || !$isunknown(
      o_ans_event
  )));

  a_one_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(youngest));

  a_youngest_when_moving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |newly_answered |-> $onehot(youngest));

  a_answered_valid_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(newly_answered & ~table_valid)));

  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |kept |-> |(kept & head_hit));

  a_answered_needs_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(newly_answered & ~i_cleared)));

  a_one_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(decide_hit));

  a_decide_oldest_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide_valid |-> decide_hit == oldest_open);

  a_horizon_stops_before_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(decide_hit & prefix)));

  a_event_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide_valid |->
      !(|(decide_hit & (answered_r | decided_r))));

  a_answer_bank_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !answer_enable |->
      answered_nxt == answered_r && decided_nxt == decided_r);

  a_accept_blocks_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_irq_accept |-> !decide_valid);

  // An entry that would be decided in an accept cycle is killed or stopped by it
  logic [NUM_ENTRIES-1:0] accept_open;

  assign accept_open = table_valid & i_settled & ~i_cleared & ~answered_r & older_ready &
      ~i_kill_mask & ~irq_stop_hit;

  a_accept_leaves_no_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_irq_accept |-> accept_open == '0);

  a_irq_stop_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(|(irq_stop_hit & (~table_valid | decided_r | i_kill_mask))));

  a_decided_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(decided_r & ~answered_r)));

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_entry_assert
    a_event_marks_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ans_event_valid &&
        o_ans_event.tag == vcu_tag_t'(e) |-> o_decided[e] && o_answered[e]);

    a_event_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ans_event_valid &&
        o_ans_event.tag == vcu_tag_t'(e) |->
        (o_ans_event.kind == ANS_TRAP && o_ans_event.vl == i_entry[e].vl &&
         VL_W'(o_ans_event.vstart) == o_stop[e] && o_decided_kind[e] == ANS_TRAP) ||
        (o_ans_event.kind == ANS_TRIM && o_ans_event.vstart == '0 && o_ans_event.vl != '0 &&
         o_ans_event.vl == o_stop[e] && o_decided_kind[e] == ANS_TRIM));

    a_stop_within_evl :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] |-> o_stop[e] <= i_entry[e].evl);

    a_horizon_skips_interrupted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ans_valid && i_valid[e] &&
        decided_r[e] && gen_stop[e].stop_intr |-> o_ans_stag != i_entry[e].stag);

    a_stop_holds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] && decided_r[e] && !alloc_hit[e]
        |=> $stable(
        gen_stop[e].stop
    ));
  end

  a_event_kind_one_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ans_event_valid |-> o_ans_event.kind inside {ANS_TRAP, ANS_TRIM});

`endif

endmodule
