// Retirement

module avc_retire
  import avc_pkg::FFLAGS_W;
  import avc_pkg::VL_W;
  import avc_pkg::scalar_tag_t;
  import avc_pkg::vcu_tag_t;
  import avc_pkg::entry_t;
  import avc_pkg::retire_t;
  import avc_pkg::RET_COMPLETE;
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
    // Only the scalar tag and vl are read.
    input entry_t i_entry[NUM_ENTRIES],
    // verilator lint_on UNUSEDSIGNAL
    input vcu_tag_t i_head,
    input logic [NUM_ENTRIES-1:0] i_resolved,
    input logic [NUM_ENTRIES-1:0] i_answered,
    input logic [NUM_ENTRIES-1:0] i_finished,
    input logic [NUM_ENTRIES-1:0] i_release_done,

    // Accrued flags of the head
    input logic [FFLAGS_W-1:0] i_retire_fflags,
    input logic                i_retire_vxsat,

    // Retirement
    output logic    o_retire,
    output logic    o_ret_valid,
    output retire_t o_ret
);

  logic [NUM_ENTRIES-1:0] head_hit;
  logic [NUM_ENTRIES-1:0] ready;
  scalar_tag_t head_stag;
  logic [VL_W-1:0] head_vl;
  retire_t ret_nxt;
  logic ret_valid_r;
  logic ret_gclk;
  retire_t ret_r;

  // Select the head
  always_comb begin
    head_stag = '0;
    head_vl   = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      head_hit[e] = i_head == vcu_tag_t'(e);
      ready[e] = i_valid[e] && i_resolved[e] && i_answered[e] && i_finished[e] && i_release_done[e];
      if (head_hit[e]) begin
        head_stag = i_entry[e].stag;
        head_vl   = i_entry[e].vl;
      end
    end
  end

  assign o_retire = |(ready & head_hit);

  // Build the retire record
  // Every entry that retires here has completed, so vstart is 0 and vl is the
  // dispatched vl.
  always_comb begin
    ret_nxt.stag = head_stag;
    ret_nxt.tag = i_head;
    ret_nxt.outcome = RET_COMPLETE;
    ret_nxt.vstart = '0;
    ret_nxt.vl = head_vl;
    ret_nxt.fflags = i_retire_fflags;
    ret_nxt.vxsat = i_retire_vxsat;
  end

  // Register the record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= o_retire;
    end
  end

  avc_clock_gate u_ret_gate (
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

  a_retire_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire |-> |(i_valid & head_hit));

  a_retire_resolved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire |-> |(i_resolved & head_hit));

  a_record_follows_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire |=> o_ret_valid && (o_ret.tag
      == $past(
      i_head
  )));

  a_record_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid |-> !$isunknown(o_ret));

  a_record_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid && last_valid_r |->
      o_ret.tag == ((last_tag_r == vcu_tag_t'(NUM_ENTRIES - 1)) ? '0 : last_tag_r + 1'b1));
`endif

endmodule
