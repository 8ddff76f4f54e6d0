// Squash and recovery

module avc_squash
  import avc_pkg::KILL_DRAIN;
  import avc_pkg::TAG_W;
  import avc_pkg::scalar_tag_t;
  import avc_pkg::vcu_tag_t;
  import avc_pkg::entry_t;
  import avc_pkg::stag_older;
#(
    parameter int NUM_ENTRIES = avc_pkg::NUM_ENTRIES,
    // verilator lint_off UNUSEDPARAM
    // The group and element sizes are not used here, and stay for the common unit parameter set.
    parameter int VLEN = avc_pkg::VLEN,
    parameter int MAX_GROUPS = avc_pkg::MAX_GROUPS,
    parameter int MAX_ELEMS = avc_pkg::MAX_ELEMS
    // verilator lint_on UNUSEDPARAM
) (
    input logic i_clk,
    input logic i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // No clock gate is placed here.
    input logic i_test_en,
    // verilator lint_on UNUSEDSIGNAL

    // Allocation
    input logic     i_alloc,
    input vcu_tag_t i_alloc_tag,
    // verilator lint_off UNUSEDSIGNAL
    // Only the scalar tag is read.
    input entry_t   i_alloc_entry,
    // verilator lint_on UNUSEDSIGNAL

    // Table state
    input logic [NUM_ENTRIES-1:0] i_valid,
    input logic [NUM_ENTRIES-1:0] i_resolved,
    // verilator lint_off UNUSEDSIGNAL
    // Only the scalar tag is read.
    input entry_t i_entry[NUM_ENTRIES],
    // verilator lint_on UNUSEDSIGNAL
    input vcu_tag_t i_head,
    input logic i_reserved_valid,
    input vcu_tag_t i_reserved_tag,

    // Trap or trim decision
    input logic     i_decide_valid,
    input vcu_tag_t i_decide_tag,

    // Scalar flush
    input logic        i_flush_valid,
    input scalar_tag_t i_flush_stag,

    // Interrupt kill
    input logic                   i_point_valid,
    input logic [NUM_ENTRIES-1:0] i_point_mask,

    // Kill
    output logic [NUM_ENTRIES-1:0] o_kill_mask,
    output logic [NUM_ENTRIES-1:0] o_kill_other,
    output logic                   o_kill_dispatch,
    output logic                   o_drain,
    output logic                   o_broadcast_valid,
    output logic [NUM_ENTRIES-1:0] o_broadcast_mask,

    // Protocol errors
    output logic o_err_flush_resolved
);

  localparam int ENTRY_BITS = $clog2(NUM_ENTRIES);
  localparam int COUNT_W = $clog2(KILL_DRAIN + 1);

  typedef logic [ENTRY_BITS-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;

  if (NUM_ENTRIES != 2 ** ENTRY_BITS || NUM_ENTRIES > 2 ** TAG_W) begin : g_bad_entries
    $error("NUM_ENTRIES must be a power of two that fits vcu_tag_t");
  end
  if (KILL_DRAIN < 1) begin : g_bad_drain
    $error("KILL_DRAIN must be at least one cycle");
  end

  // Mark the entries younger than a point
  // Ages are distances from the head, so a constant entry index leaves one
  // subtract of the point and a 4-bit compare per entry.
  function automatic logic [NUM_ENTRIES-1:0] from_point(index_t point, index_t head);
    index_t point_age;
    index_t entry_age;
    logic [NUM_ENTRIES-1:0] suffix;
    point_age = point - head;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      entry_age = index_t'(e) - head;
      suffix[e] = entry_age > point_age;
    end
    return suffix;
  endfunction

  index_t head_index;
  logic [NUM_ENTRIES-1:0] alloc_hit;
  logic [NUM_ENTRIES-1:0] reserved_hit;
  logic [NUM_ENTRIES-1:0] member;

  assign head_index = i_head[ENTRY_BITS-1:0];

  // Decode the allocation and the reserved slot
  // The reserved slot keeps its valid bit but stands outside the age order of
  // the table, so only the other valid entries are members.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      alloc_hit[e] = i_alloc && (i_alloc_tag == vcu_tag_t'(e));
      reserved_hit[e] = i_reserved_valid && (i_reserved_tag == vcu_tag_t'(e));
    end
    member = i_valid & ~reserved_hit;
  end

  // Kill past the trap point and the interrupt point
  // The interrupt unit builds its mask from registered state ahead of the
  // accept, which keeps its point off the kill paths.
  logic [NUM_ENTRIES-1:0] decide_suffix;
  logic [NUM_ENTRIES-1:0] decide_mask;
  logic [NUM_ENTRIES-1:0] interrupt_mask;
  logic point_alloc;

  always_comb begin
    decide_suffix = '0;
    if (i_decide_valid) begin
      decide_suffix = from_point(i_decide_tag[ENTRY_BITS-1:0], head_index);
    end
    decide_mask = decide_suffix & member;
    interrupt_mask = i_point_valid ? (i_point_mask & member) : '0;
  end

  // A dispatch in this cycle is younger than every table entry, so any point kill takes it.
  assign point_alloc = i_decide_valid || i_point_valid;

  // Kill past the flush tag
  // Resolution counts from the cycle after the horizon, so the check reads the
  // registered resolved bits and a same-cycle dispatch is never resolved here.
  logic [NUM_ENTRIES-1:0] flush_younger;
  logic flush_resolved;
  logic flush_take;
  logic [NUM_ENTRIES-1:0] flush_mask;
  logic flush_alloc;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      flush_younger[e] = i_valid[e] && stag_older(i_flush_stag, i_entry[e].stag);
    end
    flush_resolved = |(flush_younger & i_resolved);
    flush_take = i_flush_valid && !flush_resolved;
    flush_mask = flush_take ? flush_younger : '0;
    flush_alloc = flush_take && stag_older(i_flush_stag, i_alloc_entry.stag);
  end

  // Merge the sources
  // Every source is a suffix in age order, so the OR is the suffix of the oldest point. The
  // dispatch of this cycle has a bit of its own, so that neither output waits for the late
  // allocate and a full table's retiring head never reads as killed when its slot is refilled.
  // Only the broadcast carries the merged mask.
  logic [NUM_ENTRIES-1:0] broadcast_nxt;
  logic any_kill;

  // Keep this cycle's trap decision out of the other sources' mask
  // A decision kills only entries younger than the decided one, which are
  // never answered or released yet, so the answer horizon and the store
  // release take o_kill_other and keep the decision off their timing paths.
  assign o_kill_other = interrupt_mask | flush_mask;
  assign o_kill_mask = decide_mask | o_kill_other;
  assign o_kill_dispatch = point_alloc || flush_alloc;
  assign broadcast_nxt = o_kill_mask | (alloc_hit & {NUM_ENTRIES{o_kill_dispatch}});
  assign any_kill = |broadcast_nxt;

  // Count the drain window
  count_t drain_count_r;
  count_t drain_count_nxt;
  logic   drain_r;
  logic   drain_nxt;

  always_comb begin
    if (any_kill) begin
      drain_count_nxt = count_t'(KILL_DRAIN);
    end else if (drain_count_r != '0) begin
      drain_count_nxt = drain_count_r - count_t'(1);
    end else begin
      drain_count_nxt = '0;
    end
    drain_nxt = drain_count_nxt != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_count_r <= '0;
      drain_r <= 1'b0;
    end else begin
      drain_count_r <= drain_count_nxt;
      drain_r <= drain_nxt;
    end
  end

  assign o_drain = drain_r;

  // Register the broadcast
  logic broadcast_valid_r;
  logic [NUM_ENTRIES-1:0] broadcast_mask_r;
  logic err_flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      broadcast_valid_r <= 1'b0;
      err_flush_r <= 1'b0;
    end else begin
      broadcast_valid_r <= any_kill;
      err_flush_r <= i_flush_valid && flush_resolved;
    end
  end

  logic broadcast_gclk;

  avc_clock_gate #(
      .FLOPS(NUM_ENTRIES)
  ) u_broadcast_gate (
      .i_clk    (i_clk),
      .i_enable (any_kill),
      .i_test_en(i_test_en),
      .o_gclk   (broadcast_gclk)
  );

  always_ff @(posedge broadcast_gclk) begin
    broadcast_mask_r <= broadcast_nxt;
  end

  assign o_broadcast_valid = broadcast_valid_r;
  assign o_broadcast_mask = broadcast_mask_r;
  assign o_err_flush_resolved = err_flush_r;

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Drain counter and window, broadcast valid and the flush error pulse
  localparam int UNGATED_FLOPS = COUNT_W + 3;

  int unsigned total_flops;
  int unsigned enabled_flops;

  assign total_flops   = UNGATED_FLOPS + u_broadcast_gate.total_flops;
  assign enabled_flops = UNGATED_FLOPS + u_broadcast_gate.enabled_flops;
`endif

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_ENTRIES-1:0] order_break;
  logic alloc_spared;
  index_t age[NUM_ENTRIES];

  // A killed member must be younger than every surviving member, and an
  // accepted dispatch must be killed with any member kill.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      age[e] = index_t'(e) - head_index;
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      order_break[e] = 1'b0;
      for (int other = 0; other < NUM_ENTRIES; other++) begin
        if (o_kill_mask[e] && member[other] && !o_kill_mask[other] && (age[other] > age[e])) begin
          order_break[e] = 1'b1;
        end
      end
    end
    alloc_spared = i_alloc && !o_kill_dispatch && (o_kill_mask != '0);
  end

  a_kill_suffix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_break == '0 && !alloc_spared);

  a_kill_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_kill_mask & ~member) == '0);

  a_reserved_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_kill_mask & reserved_hit) == '0);

  a_flush_spares_resolved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (flush_mask & i_resolved) == '0);

  a_decide_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide_valid |-> member[i_decide_tag[ENTRY_BITS-1:0]]);

  a_drain_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      any_kill |=> o_drain && o_broadcast_valid && drain_count_r == count_t'(KILL_DRAIN));

  a_drain_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !any_kill && drain_count_r <= count_t'(1) |=> !o_drain);

  a_broadcast_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_kill |=> o_broadcast_mask == $past(
      broadcast_nxt
  ));

  a_broadcast_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_drain, o_broadcast_valid, o_kill_mask}
  ) && (!o_broadcast_valid || !$isunknown(
      o_broadcast_mask
  )));

  // Protocol errors from the scalar core
  a_flush_not_resolved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_flush_valid && flush_resolved));
`endif

endmodule
