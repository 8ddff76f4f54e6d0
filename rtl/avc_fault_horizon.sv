// Fault horizon

module avc_fault_horizon
  import avc_pkg::vcu_tag_t;
  import avc_pkg::scalar_tag_t;
  import avc_pkg::entry_t;
  import avc_pkg::answer_t;
#(
    parameter int NUM_ENTRIES = avc_pkg::NUM_ENTRIES,
    // verilator lint_off UNUSEDPARAM
    // Group and element sizes are used by the trap answers, which are not built yet.
    parameter int VLEN = avc_pkg::VLEN,
    parameter int MAX_GROUPS = avc_pkg::MAX_GROUPS,
    parameter int MAX_ELEMS = avc_pkg::MAX_ELEMS
    // verilator lint_on UNUSEDPARAM
) (
    input logic i_clk,
    input logic i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // No clock gate is placed here yet.
    input logic i_test_en,
    // verilator lint_on UNUSEDSIGNAL

    // Allocation
    input logic     i_alloc,
    input vcu_tag_t i_alloc_tag,

    // Table state
    input logic [NUM_ENTRIES-1:0] i_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the scalar tag is read.
    input entry_t i_entry[NUM_ENTRIES],
    // verilator lint_on UNUSEDSIGNAL
    input vcu_tag_t i_head,
    input logic [NUM_ENTRIES-1:0] i_kill_mask,

    // Translation state
    input logic [NUM_ENTRIES-1:0] i_cleared,

    // Answers
    output logic [NUM_ENTRIES-1:0] o_answered,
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

  logic [NUM_ENTRIES-1:0] alloc_hit;
  logic [NUM_ENTRIES-1:0] ready;
  logic [NUM_ENTRIES-1:0] answered_nxt;
  logic [NUM_ENTRIES-1:0] newly_answered;
  logic [NUM_ENTRIES-1:0] youngest;
  scalar_tag_t horizon_nxt;
  logic [NUM_ENTRIES-1:0] answered_r;
  logic ans_valid_r;
  scalar_tag_t ans_stag_r;

  // Extend the answered prefix from the head
  // An entry killed in this cycle stops the prefix, so the horizon never
  // names a removed instruction.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      alloc_hit[e] = i_alloc && (i_alloc_tag == vcu_tag_t'(e));
    end
    ready = i_valid & ~i_kill_mask & (answered_r | i_cleared);
    answered_nxt = all_through(ready, i_head);
    newly_answered = answered_nxt & ~answered_r;
  end

  // Find the youngest answered entry
  always_comb begin
    horizon_nxt = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      youngest[e] = answered_nxt[e] && (!answered_nxt[(e+1)%NUM_ENTRIES] ||
          (i_head == vcu_tag_t'((e + 1) % NUM_ENTRIES)));
      if (youngest[e]) horizon_nxt = i_entry[e].stag;
    end
  end

  // Update the answered bits
  // A bit is set once and cleared only by a new dispatch into its slot, so it
  // survives retirement of older entries and kills of younger ones.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answered_r <= '0;
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (alloc_hit[e]) begin
          answered_r[e] <= 1'b0;
        end else if (newly_answered[e]) begin
          answered_r[e] <= 1'b1;
        end
      end
    end
  end

  assign o_answered = answered_r;

  // Register the horizon when it moves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ans_valid_r <= 1'b0;
    end else begin
      ans_valid_r <= |newly_answered;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|newly_answered) ans_stag_r <= horizon_nxt;
  end

  assign o_ans_valid = ans_valid_r;
  assign o_ans_stag = ans_stag_r;
  assign o_ans_event_valid = 1'b0;
  assign o_ans_event = '0;

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_ENTRIES-1:0] head_hit;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      head_hit[e] = i_head == vcu_tag_t'(e);
    end
  end

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_answered, o_ans_valid}
  ) && (!o_ans_valid || !$isunknown(
      o_ans_stag
  )));

  a_one_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(youngest));

  a_youngest_when_moving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |newly_answered |-> $onehot(youngest));

  a_answered_valid_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(newly_answered & ~i_valid)));

  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |answered_nxt |-> |(answered_nxt & head_hit));

  a_answered_needs_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(newly_answered & ~i_cleared)));
`endif

endmodule
