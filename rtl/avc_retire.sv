// Retirement

module avc_retire
  import avc_pkg::FFLAGS_W;
  import avc_pkg::VL_W;
  import avc_pkg::VSTART_W;
  import avc_pkg::scalar_tag_t;
  import avc_pkg::vcu_tag_t;
  import avc_pkg::entry_t;
  import avc_pkg::retire_t;
  import avc_pkg::answer_kind_e;
  import avc_pkg::ANS_TRAP;
  import avc_pkg::ANS_TRIM;
  import avc_pkg::ANS_INTR;
  import avc_pkg::RET_COMPLETE;
  import avc_pkg::RET_TRAPPED;
  import avc_pkg::RET_TRIMMED;
  import avc_pkg::RET_INTERRUPTED;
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
    input logic i_test_en,

    // Table state
    input logic [NUM_ENTRIES-1:0] i_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the scalar tag, vl and evl are read.
    input entry_t i_entry[NUM_ENTRIES],
    // verilator lint_on UNUSEDSIGNAL
    input vcu_tag_t i_head,
    input logic [NUM_ENTRIES-1:0] i_resolved,
    input logic [NUM_ENTRIES-1:0] i_answered,
    input logic [NUM_ENTRIES-1:0] i_finished,
    input logic [NUM_ENTRIES-1:0] i_release_done,

    // Reserved slot
    input logic     i_reserved_valid,
    input vcu_tag_t i_reserved_tag,

    // Trap and trim decisions
    input logic         [NUM_ENTRIES-1:0] i_decided,
    input answer_kind_e                   i_decided_kind[NUM_ENTRIES],
    input logic         [       VL_W-1:0] i_stop        [NUM_ENTRIES],

    // Accrued flags of the retire candidate
    input logic [FFLAGS_W-1:0] i_retire_fflags,
    input logic                i_retire_vxsat,

    // Interrupt hold
    input logic i_irq_hold,

    // Retirement
    output logic     o_retire,
    output logic     o_retire_ready,
    output vcu_tag_t o_retire_tag,
    output logic     o_ret_valid,
    output retire_t  o_ret
);

  vcu_tag_t candidate;
  logic [NUM_ENTRIES-1:0] candidate_hit;
  logic [NUM_ENTRIES-1:0] ready;
  scalar_tag_t candidate_stag;
  logic [VL_W-1:0] candidate_vl;
  logic candidate_decided;
  answer_kind_e candidate_kind;
  logic [VL_W-1:0] candidate_stop;
  retire_t ret_nxt;
  logic ret_valid_r;
  logic ret_gclk;
  retire_t ret_r;

  // Pick the reserved entry, else the head
  // Every table entry is younger than the reserved entry, so the head waits
  // while the slot is held even when it is ready itself.
  assign candidate = i_reserved_valid ? i_reserved_tag : i_head;

  always_comb begin
    candidate_stag = '0;
    candidate_vl = '0;
    candidate_decided = 1'b0;
    candidate_kind = ANS_TRAP;
    candidate_stop = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      candidate_hit[e] = candidate == vcu_tag_t'(e);
      ready[e] = i_valid[e] && i_resolved[e] && i_answered[e] && i_finished[e] && i_release_done[e];
      if (candidate_hit[e]) begin
        candidate_stag = i_entry[e].stag;
        candidate_vl = i_entry[e].vl;
        candidate_decided = i_decided[e];
        candidate_kind = i_decided_kind[e];
        candidate_stop = i_stop[e];
      end
    end
  end

  // Offer the retirement before the interrupt hold
  // Dispatch applies the hold itself, so it reads this lightly loaded copy.
  assign o_retire_ready = |(ready & candidate_hit);
  assign o_retire = o_retire_ready && !i_irq_hold;
  assign o_retire_tag = candidate;

  // Build the retire record
  // A trap or an interrupt keeps the dispatched vl and restarts at the stop,
  // and a trim shortens vl to the stop. The stop of a decided entry lies below
  // evl, so it fits vstart.
  always_comb begin
    ret_nxt.stag = candidate_stag;
    ret_nxt.tag = candidate;
    ret_nxt.outcome = RET_COMPLETE;
    ret_nxt.vstart = '0;
    ret_nxt.vl = candidate_vl;
    ret_nxt.fflags = i_retire_fflags;
    ret_nxt.vxsat = i_retire_vxsat;
    if (candidate_decided && (candidate_kind == ANS_TRIM)) begin
      ret_nxt.outcome = RET_TRIMMED;
      ret_nxt.vl = candidate_stop;
    end else if (candidate_decided) begin
      ret_nxt.outcome = (candidate_kind == ANS_INTR) ? RET_INTERRUPTED : RET_TRAPPED;
      ret_nxt.vstart  = candidate_stop[VSTART_W-1:0];
    end
  end

  // Register the record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= o_retire;
    end
  end

  avc_clock_gate #(
      .FLOPS($bits(retire_t))
  ) u_ret_gate (
      .i_clk    (i_clk),
      .i_enable (o_retire),
      .i_test_en(i_test_en),
      .o_gclk   (ret_gclk)
  );

  always_ff @(posedge ret_gclk) begin
    ret_r <= ret_nxt;
  end

  assign o_ret_valid = ret_valid_r;
  assign o_ret = ret_r;

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Record valid
  localparam int UNGATED_FLOPS = 1;

  int unsigned total_flops;
  int unsigned enabled_flops;

  assign total_flops   = UNGATED_FLOPS + u_ret_gate.total_flops;
  assign enabled_flops = UNGATED_FLOPS + u_ret_gate.enabled_flops;
`endif

  // Assertions
`ifndef SYNTHESIS
  logic last_valid_r;
  vcu_tag_t last_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else if (o_ret_valid) begin
      last_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_ret_valid) last_tag_r <= o_ret.tag;
  end

  logic [NUM_ENTRIES-1:0] retire_hit;

  assign retire_hit = ready & candidate_hit;

  a_hold_blocks_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_irq_hold |-> !o_retire);

  a_one_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(retire_hit));

  a_retire_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire |-> |(i_valid & candidate_hit));

  a_retire_resolved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire |-> |(i_resolved & candidate_hit));

  a_reserved_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire && i_reserved_valid |-> o_retire_tag == i_reserved_tag);

  logic [VL_W-1:0] candidate_evl;

  always_comb begin
    candidate_evl = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (candidate_hit[e]) candidate_evl = i_entry[e].evl;
    end
  end

  a_decided_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire && candidate_decided |-> candidate_kind inside {ANS_TRAP, ANS_TRIM, ANS_INTR}
      && candidate_stop < candidate_evl);

  a_record_follows_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire |=> o_ret_valid && (o_ret.tag
      == $past(
      o_retire_tag
  )));

  a_record_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid |-> !$isunknown(o_ret));

  a_record_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid && last_valid_r |->
      o_ret.tag == ((last_tag_r == vcu_tag_t'(NUM_ENTRIES - 1)) ? '0 : last_tag_r + 1'b1));
`endif

endmodule
