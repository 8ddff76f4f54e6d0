// Clock-enable requests

module avc_power_ctrl
  import avc_pkg::NUM_FUS;
  import avc_pkg::NUM_LANES;
  import avc_pkg::CE_HOLD_OFF;
  import avc_pkg::op_class_e;
  import avc_pkg::entry_t;
  import avc_pkg::wake_t;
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
    // verilator lint_off UNUSEDSIGNAL
    // Every unit takes the scan enable, and this one has no clock gate.
    input logic i_test_en,
    // verilator lint_on UNUSEDSIGNAL

    // Entries in flight
    input logic [NUM_ENTRIES-1:0] i_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the op class and lane mask are read.
    input entry_t i_entry[NUM_ENTRIES],
    // verilator lint_on UNUSEDSIGNAL

    // Presented dispatch, decoded
    input logic                      i_disp_valid,
    input op_class_e                 i_disp_class,
    input logic      [NUM_LANES-1:0] i_disp_lanes,

    // Wake hint
    input logic  i_wake_valid,
    input wake_t i_wake,

    // Handshakes with the clock-gate controller
    output logic [  NUM_FUS-1:0] o_fu_ce_req,
    input  logic [  NUM_FUS-1:0] i_fu_ce_ack,
    output logic [NUM_LANES-1:0] o_lane_ce_req,
    input  logic [NUM_LANES-1:0] i_lane_ce_ack,

    // Clocks that run now
    output logic [  NUM_FUS-1:0] o_fu_running,
    output logic [NUM_LANES-1:0] o_lane_running,

    // Protocol error
    output logic o_err_handshake
);

  // FUs first, then lanes
  // A wake hint is a need for CE_HOLD_OFF cycles, which the hold-off then
  // extends by as many again, so the counter reaches twice the hold-off.
  localparam int TARGETS = NUM_FUS + NUM_LANES;
  localparam int NEED_HOLD = CE_HOLD_OFF - 1;
  localparam int WAKE_HOLD = 2 * CE_HOLD_OFF - 2;
  localparam int HOLD_W = $clog2(WAKE_HOLD + 1);

  typedef logic [TARGETS-1:0] targets_t;
  typedef logic [HOLD_W-1:0] hold_t;

  // Decode an op class to its FU
  function automatic logic [NUM_FUS-1:0] fu_onehot(op_class_e op_class);
    logic [NUM_FUS-1:0] onehot;
    for (int f = 0; f < NUM_FUS; f++) begin
      onehot[f] = op_class == op_class_e'(f);
    end
    return onehot;
  endfunction

  targets_t use_needs;
  targets_t disp_needs;
  targets_t wake_needs;
  targets_t need;
  targets_t ack;
  targets_t ack_r;
  targets_t req_r;
  targets_t req_nxt;
  targets_t want;
  targets_t rise;
  targets_t fall;
  targets_t bad_ack;
  hold_t hold_r[TARGETS];
  hold_t hold_nxt[TARGETS];
  logic err_r;

  // Gather the needs of the valid entries
  // The reserved entry keeps its valid bit, so it holds its clocks too.
  always_comb begin
    logic [  NUM_FUS-1:0] fus;
    logic [NUM_LANES-1:0] lanes;
    fus   = '0;
    lanes = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (i_valid[e]) begin
        fus   = fus | fu_onehot(i_entry[e].op_class);
        lanes = lanes | i_entry[e].lane_mask;
      end
    end
    use_needs = {lanes, fus};
  end

  // Add the presented dispatch and the wake hint
  assign disp_needs = i_disp_valid ? {i_disp_lanes, fu_onehot(i_disp_class)} : '0;
  assign wake_needs = i_wake_valid ? {i_wake.lanes, fu_onehot(i_wake.op_class)} : '0;
  assign need = use_needs | disp_needs | wake_needs;

  // Hold each request for CE_HOLD_OFF cycles past its last need
  // The counter keeps the later of its own end and the end of a new need.
  always_comb begin
    for (int t = 0; t < TARGETS; t++) begin
      hold_t count;
      count = (hold_r[t] != '0) ? hold_r[t] - hold_t'(1) : '0;
      if (wake_needs[t]) begin
        hold_nxt[t] = hold_t'(WAKE_HOLD);
      end else if (need[t] && count < hold_t'(NEED_HOLD)) begin
        hold_nxt[t] = hold_t'(NEED_HOLD);
      end else begin
        hold_nxt[t] = count;
      end
      want[t] = need[t] || (hold_r[t] != '0);
    end
  end

  // Step the four-phase handshakes
  // A request rises only while its acknowledge is low and falls only while it
  // is high, whatever the acknowledge does, so a bad acknowledge only delays it.
  assign ack = {i_lane_ce_ack, i_fu_ce_ack};

  always_comb begin
    for (int t = 0; t < TARGETS; t++) begin
      if (req_r[t]) begin
        req_nxt[t] = !(ack[t] && !want[t]);
      end else begin
        req_nxt[t] = want[t] && !ack[t];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= '0;
      for (int t = 0; t < TARGETS; t++) begin
        hold_r[t] <= '0;
      end
    end else begin
      req_r <= req_nxt;
      for (int t = 0; t < TARGETS; t++) begin
        hold_r[t] <= hold_nxt[t];
      end
    end
  end

  // Mask the requests in reset
  // The register still holds its old value in the first reset cycle.
  assign o_fu_ce_req = req_r[NUM_FUS-1:0] & {NUM_FUS{i_rst_n}};
  assign o_lane_ce_req = req_r[TARGETS-1:NUM_FUS] & {NUM_LANES{i_rst_n}};

  // Report the running clocks
  assign o_fu_running = req_r[NUM_FUS-1:0] & i_fu_ce_ack;
  assign o_lane_running = req_r[TARGETS-1:NUM_FUS] & i_lane_ce_ack;

  // Check the acknowledges
  // The previous acknowledge is sampled in reset cycles too and is not reset,
  // so an acknowledge that is still high from before a reset falls legally.
  always_ff @(posedge i_clk) begin
    ack_r <= ack;
  end

  assign rise = ack & ~ack_r;
  assign fall = ~ack & ack_r;
  assign bad_ack = (rise & ~req_r) | (fall & req_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= 1'b0;
    end else begin
      err_r <= |bad_ack;
    end
  end

  assign o_err_handshake = err_r;

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Requests, sampled acknowledges, hold counters and the error pulse
  localparam int UNGATED_FLOPS = TARGETS * (2 + HOLD_W) + 1;

  int unsigned total_flops;
  int unsigned enabled_flops;

  assign total_flops   = UNGATED_FLOPS;
  assign enabled_flops = UNGATED_FLOPS;
`endif

  // Assertions
`ifndef SYNTHESIS
  a_req_rises_with_ack_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (req_nxt & ~req_r & ack) == '0);

  a_req_falls_with_ack_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (req_r & ~req_nxt & ~ack) == '0);

  a_req_cleared_by_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> req_r == '0);

  a_req_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_fu_ce_req == '0 && o_lane_ce_req == '0);

  a_used_clocks_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (use_needs & ~req_r) == '0);

  a_wanted_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (req_r & want & ~req_nxt) == '0);

  a_idle_request_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (req_r & ~want & ack & req_nxt) == '0);

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({req_r, o_err_handshake}));

  // Protocol error from the clock-gate controller
  a_ce_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_ack == '0);
`endif

endmodule
