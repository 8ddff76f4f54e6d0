// Andradite-VCU top level

module avc_vcu
  import avc_pkg::NUM_FUS;
  import avc_pkg::NUM_LANES;
  import avc_pkg::XLATE_PORTS;
  import avc_pkg::VL_W;
  import avc_pkg::FFLAGS_W;
  import avc_pkg::CAUSE_W;
  import avc_pkg::TVAL_W;
  import avc_pkg::ERR_W;
  import avc_pkg::ERR_REPORT_FREE;
  import avc_pkg::ERR_FLUSH_RESOLVED;
  import avc_pkg::ERR_GROUP_RANGE;
  import avc_pkg::ERR_WRITE_DONE;
  import avc_pkg::ERR_XLATE_RANGE;
  import avc_pkg::ERR_XLATE_FREE;
  import avc_pkg::ERR_CE_HANDSHAKE;
  import avc_pkg::FU_STORE;
  import avc_pkg::scalar_tag_t;
  import avc_pkg::vcu_tag_t;
  import avc_pkg::dispatch_t;
  import avc_pkg::entry_t;
  import avc_pkg::write_req_t;
  import avc_pkg::complete_t;
  import avc_pkg::xlate_t;
  import avc_pkg::answer_t;
  import avc_pkg::retire_t;
  import avc_pkg::release_t;
  import avc_pkg::wake_t;
  import avc_pkg::irq_accept_t;
  import avc_pkg::answer_kind_e;
  import avc_pkg::stag_older;
#(
    parameter int NUM_ENTRIES = avc_pkg::NUM_ENTRIES,
    parameter int VLEN = avc_pkg::VLEN,
    parameter int MAX_GROUPS = avc_pkg::MAX_GROUPS,
    parameter int MAX_ELEMS = avc_pkg::MAX_ELEMS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Dispatch
    input  logic      i_disp_valid,
    input  dispatch_t i_disp,
    output logic      o_disp_ready,
    output vcu_tag_t  o_disp_tag,

    // Resolution and flush
    input logic        i_resolve_valid,
    input scalar_tag_t i_resolve_stag,
    input logic        i_flush_valid,
    input scalar_tag_t i_flush_stag,

    // Write requests
    input  logic       [NUM_FUS-1:0]           i_wr_req_valid,
    input  write_req_t [NUM_FUS-1:0]           i_wr_req,
    output logic       [NUM_FUS-1:0]           o_wr_grant,
    output logic       [NUM_FUS-1:0][VL_W-1:0] o_wr_elem_limit,

    // Completion reports
    input logic      [NUM_FUS-1:0] i_cpl_valid,
    input complete_t [NUM_FUS-1:0] i_cpl,

    // Translation reports
    input logic   [XLATE_PORTS-1:0] i_xlate_valid,
    input xlate_t [XLATE_PORTS-1:0] i_xlate,

    // Answers
    output logic        o_ans_valid,
    output scalar_tag_t o_ans_stag,
    output logic        o_ans_event_valid,
    output answer_t     o_ans_event,

    // Retirement
    output logic    o_ret_valid,
    output retire_t o_ret,

    // Kill broadcast
    output logic                   o_kill_valid,
    output logic [NUM_ENTRIES-1:0] o_kill_mask,

    // Store release
    output logic     o_rel_valid,
    output release_t o_rel,

    // Chaining
    output logic [NUM_ENTRIES-1:0]                 o_chain_live,
    output logic [NUM_ENTRIES-1:0][MAX_GROUPS-1:0] o_chain_groups,

    // Settled query
    input  logic        i_flagq_valid,
    input  scalar_tag_t i_flagq_stag,
    output logic        o_flagq_settled,

    // Interrupts
    input  logic        i_irq_pending,
    output logic        o_irq_accept_valid,
    output irq_accept_t o_irq_accept,

    // Clock-enable requests
    input  logic                  i_wake_valid,
    input  wake_t                 i_wake,
    output logic  [  NUM_FUS-1:0] o_fu_ce_req,
    input  logic  [  NUM_FUS-1:0] i_fu_ce_ack,
    output logic  [NUM_LANES-1:0] o_lane_ce_req,
    input  logic  [NUM_LANES-1:0] i_lane_ce_ack,

    // Protocol errors
    output logic [ERR_W-1:0] o_err_status
);

  // Dispatch
  logic alloc;
  vcu_tag_t alloc_tag;
  entry_t alloc_entry;

  // Op table
  logic [NUM_ENTRIES-1:0] valid;
  entry_t entry[NUM_ENTRIES];
  vcu_tag_t head;
  vcu_tag_t tail;
  logic full;
  logic [NUM_ENTRIES-1:0] resolved;
  logic reserved_valid;
  vcu_tag_t reserved_tag;

  // Squash
  logic [NUM_ENTRIES-1:0] kill_mask;
  logic [NUM_ENTRIES-1:0] kill_other;
  logic kill_dispatch;
  logic drain;
  logic kill_valid;
  logic [NUM_ENTRIES-1:0] broadcast_mask;
  logic flush_err_resolved;

  // Completion
  logic [MAX_GROUPS-1:0] done_groups[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] finished;
  logic [MAX_GROUPS-1:0] chain_groups[NUM_ENTRIES];

  // Translation, grant and answers
  logic [NUM_ENTRIES-1:0] cleared;
  logic [VL_W-1:0] frontier[NUM_ENTRIES];
  // verilator lint_off UNUSEDSIGNAL
  // Nothing in this build reads the fault record bit.
  logic [NUM_ENTRIES-1:0] fault_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic [MAX_GROUPS-1:0] granted_groups[NUM_ENTRIES];
  logic [VL_W-1:0] release_limit[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] released;
  logic [NUM_ENTRIES-1:0] wrote;
  logic [VL_W-1:0] fault_elem[NUM_ENTRIES];
  logic [CAUSE_W-1:0] fault_cause[NUM_ENTRIES];
  logic [TVAL_W-1:0] fault_tval[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] settled;
  logic [NUM_ENTRIES-1:0] answered;
  logic decide_valid;
  vcu_tag_t decide_tag;
  logic [NUM_ENTRIES-1:0] decided;
  answer_kind_e decided_kind[NUM_ENTRIES];
  logic [VL_W-1:0] stop[NUM_ENTRIES];
  logic [MAX_GROUPS-1:0] keep_groups[NUM_ENTRIES];
  logic [MAX_GROUPS-1:0] owed_groups[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] release_done;
  logic [NUM_FUS-1:0] wr_grant;
  logic [VL_W-1:0] wr_elem_limit[NUM_FUS];
  logic rel_valid;
  logic ans_valid;
  logic ans_event_valid;

  // Flags and retirement
  logic [FFLAGS_W-1:0] retire_fflags;
  logic retire_vxsat;
  logic retire;
  logic retire_ready;
  vcu_tag_t retire_tag;
  logic ret_valid;
  logic flagq_settled;

  // Interrupts
  logic irq_hold;
  logic irq_release_hold;
  logic irq_point_valid;
  logic [NUM_ENTRIES-1:0] irq_point_mask;
  logic irq_stop_valid;
  vcu_tag_t irq_stop_tag;
  logic [VL_W-1:0] irq_stop;
  logic irq_accept_valid;

  // Power
  logic [NUM_FUS-1:0] fu_running;
  logic [NUM_LANES-1:0] lane_running;
  logic ce_err_handshake;

  // Errors
  logic [ERR_W-1:0] intake_error;
  logic [ERR_W-1:0] completion_error;
  logic xlate_err_range;
  logic xlate_err_free;
  logic grant_err_free;
  logic grant_err_range;
  logic grant_err_done;
  logic [ERR_W-1:0] error_pulse;
  logic [ERR_W-1:0] err_status_r;

  // Port arrays
  write_req_t wr_req[NUM_FUS];
  complete_t cpl[NUM_FUS];
  xlate_t xlate[XLATE_PORTS];

  // Unpack the port buses
  always_comb begin
    for (int f = 0; f < NUM_FUS; f++) begin
      wr_req[f] = i_wr_req[f];
      cpl[f] = i_cpl[f];
      o_wr_elem_limit[f] = wr_elem_limit[f];
    end
    for (int p = 0; p < XLATE_PORTS; p++) begin
      xlate[p] = i_xlate[p];
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      o_chain_groups[e] = chain_groups[e];
    end
  end

  // Hold dispatch in the drain window and in an interrupt's hold and accept cycles
  avc_intake #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .VLEN       (VLEN),
      .MAX_GROUPS (MAX_GROUPS),
      .MAX_ELEMS  (MAX_ELEMS)
  ) u_intake (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_en     (i_test_en),
      .i_disp_valid  (i_disp_valid),
      .i_disp        (i_disp),
      .o_disp_ready  (o_disp_ready),
      .o_disp_tag    (o_disp_tag),
      .i_full        (full),
      .i_tail        (tail),
      .i_retire      (retire_ready),
      .i_drain       (drain || irq_hold),
      .i_fu_running  (fu_running),
      .i_lane_running(lane_running),
      .o_alloc       (alloc),
      .o_alloc_tag   (alloc_tag),
      .o_alloc_entry (alloc_entry),
      .o_error       (intake_error)
  );

  // Forget the stored horizon at an interrupt accept as at a trap decision
  avc_op_table #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .VLEN       (VLEN),
      .MAX_GROUPS (MAX_GROUPS),
      .MAX_ELEMS  (MAX_ELEMS)
  ) u_op_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_test_en       (i_test_en),
      .i_alloc         (alloc),
      .i_alloc_tag     (alloc_tag),
      .i_alloc_entry   (alloc_entry),
      .i_retire        (retire),
      .i_retire_tag    (retire_tag),
      .i_kill_mask     (kill_mask),
      .i_kill_dispatch (kill_dispatch),
      .i_decide_valid  (decide_valid || irq_accept_valid),
      .i_decided       (decided),
      .i_finished      (finished),
      .i_release_done  (release_done),
      .i_resolve_valid (i_resolve_valid),
      .i_resolve_stag  (i_resolve_stag),
      .o_valid         (valid),
      .o_entry         (entry),
      .o_head          (head),
      .o_tail          (tail),
      .o_full          (full),
      .o_resolved      (resolved),
      .o_reserved_valid(reserved_valid),
      .o_reserved_tag  (reserved_tag)
  );

  avc_squash #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .VLEN       (VLEN),
      .MAX_GROUPS (MAX_GROUPS),
      .MAX_ELEMS  (MAX_ELEMS)
  ) u_squash (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_test_en           (i_test_en),
      .i_alloc             (alloc),
      .i_alloc_tag         (alloc_tag),
      .i_alloc_entry       (alloc_entry),
      .i_valid             (valid),
      .i_resolved          (resolved),
      .i_entry             (entry),
      .i_head              (head),
      .i_reserved_valid    (reserved_valid),
      .i_reserved_tag      (reserved_tag),
      .i_decide_valid      (decide_valid),
      .i_decide_tag        (decide_tag),
      .i_flush_valid       (i_flush_valid),
      .i_flush_stag        (i_flush_stag),
      .i_point_valid       (irq_point_valid),
      .i_point_mask        (irq_point_mask),
      .o_kill_mask         (kill_mask),
      .o_kill_other        (kill_other),
      .o_kill_dispatch     (kill_dispatch),
      .o_drain             (drain),
      .o_broadcast_valid   (kill_valid),
      .o_broadcast_mask    (broadcast_mask),
      .o_err_flush_resolved(flush_err_resolved)
  );

  avc_completion #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .VLEN       (VLEN),
      .MAX_GROUPS (MAX_GROUPS),
      .MAX_ELEMS  (MAX_ELEMS)
  ) u_completion (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_en     (i_test_en),
      .i_alloc       (alloc),
      .i_alloc_tag   (alloc_tag),
      .i_alloc_entry (alloc_entry),
      .i_valid       (valid),
      .i_entry       (entry),
      .i_retire      (retire),
      .i_retire_tag  (retire_tag),
      .i_kill_mask   (kill_mask),
      .i_drain       (drain),
      .i_decided     (decided),
      .i_owed_groups (owed_groups),
      .i_cpl_valid   (i_cpl_valid),
      .i_cpl         (cpl),
      .o_done_groups (done_groups),
      .o_finished    (finished),
      .o_chain_live  (o_chain_live),
      .o_chain_groups(chain_groups),
      .o_error       (completion_error)
  );

  avc_xlate_track #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .VLEN       (VLEN),
      .MAX_GROUPS (MAX_GROUPS),
      .MAX_ELEMS  (MAX_ELEMS),
      .XLATE_PORTS(XLATE_PORTS)
  ) u_xlate_track (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_alloc      (alloc),
      .i_alloc_tag  (alloc_tag),
      .i_alloc_entry(alloc_entry),
      .i_valid      (valid),
      .i_kill_mask  (kill_mask),
      .i_drain      (drain),
      .i_xlate_valid(i_xlate_valid),
      .i_xlate      (xlate),
      .o_cleared    (cleared),
      .o_frontier   (frontier),
      .o_fault_valid(fault_valid),
      .o_fault_elem (fault_elem),
      .o_fault_cause(fault_cause),
      .o_fault_tval (fault_tval),
      .o_settled    (settled),
      .o_err_range  (xlate_err_range),
      .o_err_free   (xlate_err_free)
  );

  avc_write_grant #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .VLEN       (VLEN),
      .MAX_GROUPS (MAX_GROUPS),
      .MAX_ELEMS  (MAX_ELEMS)
  ) u_write_grant (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_test_en         (i_test_en),
      .i_alloc           (alloc),
      .i_alloc_tag       (alloc_tag),
      .i_alloc_entry     (alloc_entry),
      .i_valid           (valid),
      .i_resolved        (resolved),
      .i_entry           (entry),
      .i_head            (head),
      .i_kill_mask       (kill_other),
      .i_retire          (retire),
      .i_drain           (drain),
      .i_cleared         (cleared),
      .i_frontier        (frontier),
      .i_finished        (finished),
      .i_done_groups     (done_groups),
      .i_decided         (decided),
      .i_stop            (stop),
      .i_reserved_valid  (reserved_valid),
      .i_reserved_tag    (reserved_tag),
      .i_irq_hold        (irq_hold),
      .i_irq_release_hold(irq_release_hold),
      .i_wr_req_valid    (i_wr_req_valid),
      .i_wr_req          (wr_req),
      .o_wr_grant        (wr_grant),
      .o_wr_elem_limit   (wr_elem_limit),
      .o_granted_groups  (granted_groups),
      .o_keep_groups     (keep_groups),
      .o_owed_groups     (owed_groups),
      .o_rel_valid       (rel_valid),
      .o_rel             (o_rel),
      .o_release_done    (release_done),
      .o_release_limit   (release_limit),
      .o_released        (released),
      .o_wrote           (wrote),
      .o_err_free        (grant_err_free),
      .o_err_range       (grant_err_range),
      .o_err_done        (grant_err_done)
  );

  avc_fault_horizon #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .VLEN       (VLEN),
      .MAX_GROUPS (MAX_GROUPS),
      .MAX_ELEMS  (MAX_ELEMS)
  ) u_fault_horizon (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_test_en        (i_test_en),
      .i_alloc          (alloc),
      .i_alloc_tag      (alloc_tag),
      .i_alloc_entry    (alloc_entry),
      .i_valid          (valid),
      .i_entry          (entry),
      .i_head           (head),
      .i_reserved_valid (reserved_valid),
      .i_reserved_tag   (reserved_tag),
      .i_kill_mask      (kill_other),
      .i_cleared        (cleared),
      .i_settled        (settled),
      .i_fault_elem     (fault_elem),
      .i_fault_cause    (fault_cause),
      .i_fault_tval     (fault_tval),
      .i_irq_accept     (irq_accept_valid),
      .i_irq_stop_valid (irq_stop_valid),
      .i_irq_stop_tag   (irq_stop_tag),
      .i_irq_stop       (irq_stop),
      .o_decide_valid   (decide_valid),
      .o_decide_tag     (decide_tag),
      .o_answered       (answered),
      .o_decided        (decided),
      .o_decided_kind   (decided_kind),
      .o_stop           (stop),
      .o_ans_valid      (ans_valid),
      .o_ans_stag       (o_ans_stag),
      .o_ans_event_valid(ans_event_valid),
      .o_ans_event      (o_ans_event)
  );

  avc_flag_merge #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .VLEN       (VLEN),
      .MAX_GROUPS (MAX_GROUPS),
      .MAX_ELEMS  (MAX_ELEMS)
  ) u_flag_merge (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_test_en      (i_test_en),
      .i_alloc        (alloc),
      .i_alloc_tag    (alloc_tag),
      .i_valid        (valid),
      .i_entry        (entry),
      .i_done_groups  (done_groups),
      .i_retire_tag   (retire_tag),
      .i_decided      (decided),
      .i_keep_groups  (keep_groups),
      .i_cpl_valid    (i_cpl_valid),
      .i_cpl          (cpl),
      .o_retire_fflags(retire_fflags),
      .o_retire_vxsat (retire_vxsat),
      .i_flagq_valid  (i_flagq_valid),
      .i_flagq_stag   (i_flagq_stag),
      .o_flagq_settled(flagq_settled)
  );

  avc_retire #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .VLEN       (VLEN),
      .MAX_GROUPS (MAX_GROUPS),
      .MAX_ELEMS  (MAX_ELEMS)
  ) u_retire (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_test_en       (i_test_en),
      .i_valid         (valid),
      .i_entry         (entry),
      .i_head          (head),
      .i_resolved      (resolved),
      .i_answered      (answered),
      .i_finished      (finished),
      .i_release_done  (release_done),
      .i_reserved_valid(reserved_valid),
      .i_reserved_tag  (reserved_tag),
      .i_decided       (decided),
      .i_decided_kind  (decided_kind),
      .i_stop          (stop),
      .i_retire_fflags (retire_fflags),
      .i_retire_vxsat  (retire_vxsat),
      .i_irq_hold      (irq_hold),
      .o_retire        (retire),
      .o_retire_ready  (retire_ready),
      .o_retire_tag    (retire_tag),
      .o_ret_valid     (ret_valid),
      .o_ret           (o_ret)
  );

  avc_irq_ctrl #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .VLEN       (VLEN),
      .MAX_GROUPS (MAX_GROUPS),
      .MAX_ELEMS  (MAX_ELEMS)
  ) u_irq_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_test_en       (i_test_en),
      .i_irq_pending   (i_irq_pending),
      .o_accept_valid  (irq_accept_valid),
      .o_accept        (o_irq_accept),
      .i_valid         (valid),
      .i_resolved      (resolved),
      .i_entry         (entry),
      .i_head          (head),
      .i_reserved_valid(reserved_valid),
      .i_alloc         (alloc),
      .i_retire        (retire),
      .i_decided       (decided),
      .i_stop          (stop),
      .i_decide_valid  (decide_valid),
      .i_kill_mask     (kill_other),
      .i_granted_groups(granted_groups),
      .i_release_limit (release_limit),
      .i_released      (released),
      .i_wrote         (wrote),
      .o_hold          (irq_hold),
      .o_release_hold  (irq_release_hold),
      .o_point_valid   (irq_point_valid),
      .o_point_mask    (irq_point_mask),
      .o_stop_valid    (irq_stop_valid),
      .o_stop_tag      (irq_stop_tag),
      .o_stop          (irq_stop)
  );

  avc_power_ctrl #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .VLEN       (VLEN),
      .MAX_GROUPS (MAX_GROUPS),
      .MAX_ELEMS  (MAX_ELEMS)
  ) u_power_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_test_en      (i_test_en),
      .i_valid        (valid),
      .i_entry        (entry),
      .i_disp_valid   (i_disp_valid),
      .i_disp_class   (alloc_entry.op_class),
      .i_disp_lanes   (alloc_entry.lane_mask),
      .i_wake_valid   (i_wake_valid),
      .i_wake         (i_wake),
      .o_fu_ce_req    (o_fu_ce_req),
      .i_fu_ce_ack    (i_fu_ce_ack),
      .o_lane_ce_req  (o_lane_ce_req),
      .i_lane_ce_ack  (i_lane_ce_ack),
      .o_fu_running   (fu_running),
      .o_lane_running (lane_running),
      .o_err_handshake(ce_err_handshake)
  );

  // Gather protocol errors
  always_comb begin
    error_pulse = intake_error | completion_error;
    error_pulse[ERR_XLATE_RANGE] = error_pulse[ERR_XLATE_RANGE] || xlate_err_range;
    error_pulse[ERR_XLATE_FREE] = error_pulse[ERR_XLATE_FREE] || xlate_err_free;
    error_pulse[ERR_REPORT_FREE] = error_pulse[ERR_REPORT_FREE] || grant_err_free;
    error_pulse[ERR_GROUP_RANGE] = error_pulse[ERR_GROUP_RANGE] || grant_err_range;
    error_pulse[ERR_WRITE_DONE] = error_pulse[ERR_WRITE_DONE] || grant_err_done;
    error_pulse[ERR_FLUSH_RESOLVED] = error_pulse[ERR_FLUSH_RESOLVED] || flush_err_resolved;
    error_pulse[ERR_CE_HANDSHAKE] = error_pulse[ERR_CE_HANDSHAKE] || ce_err_handshake;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_status_r <= '0;
    end else begin
      err_status_r <= err_status_r | error_pulse;
    end
  end

  assign o_err_status = err_status_r;

  // Gate valid outputs in reset
  // Registered valids can still be high in the first reset cycle, so every
  // valid and grant at the port is masked by reset.
  assign o_wr_grant = wr_grant & {NUM_FUS{i_rst_n}};
  assign o_ans_valid = ans_valid && i_rst_n;
  assign o_ans_event_valid = ans_event_valid && i_rst_n;
  assign o_ret_valid = ret_valid && i_rst_n;
  assign o_kill_valid = kill_valid && i_rst_n;
  assign o_kill_mask = broadcast_mask;
  assign o_rel_valid = rel_valid && i_rst_n;
  assign o_flagq_settled = flagq_settled && i_rst_n;
  assign o_irq_accept_valid = irq_accept_valid && i_rst_n;

  // Count the flops clocked in this cycle
  // The testbench reads both sums for the idle target. The top's own flops are
  // the sticky error bits.
`ifndef SYNTHESIS
  localparam int UNGATED_FLOPS = ERR_W;

  // verilator lint_off UNUSEDSIGNAL
  int unsigned total_flops;
  int unsigned enabled_flops;
  // verilator lint_on UNUSEDSIGNAL

  assign total_flops = UNGATED_FLOPS + u_intake.total_flops + u_op_table.total_flops +
      u_squash.total_flops + u_completion.total_flops + u_xlate_track.total_flops +
      u_write_grant.total_flops + u_fault_horizon.total_flops + u_flag_merge.total_flops +
      u_retire.total_flops + u_power_ctrl.total_flops + u_irq_ctrl.total_flops;
  assign enabled_flops = UNGATED_FLOPS + u_intake.enabled_flops + u_op_table.enabled_flops +
      u_squash.enabled_flops + u_completion.enabled_flops + u_xlate_track.enabled_flops +
      u_write_grant.enabled_flops + u_fault_horizon.enabled_flops + u_flag_merge.enabled_flops +
      u_retire.enabled_flops + u_power_ctrl.enabled_flops + u_irq_ctrl.enabled_flops;
`endif

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_ENTRIES-1:0] retire_hit;
  logic [NUM_ENTRIES-1:0] younger_than_retiring;
  logic [NUM_FUS-1:0] grant_unresolved;
  logic head_retires;
  logic [NUM_ENTRIES-1:0] killed;
  vcu_tag_t head_after;

  assign head_after = (head == vcu_tag_t'(NUM_ENTRIES - 1)) ? '0 : head + 1'b1;
  assign head_retires = retire && (retire_tag == head);
  assign killed = kill_mask | ((alloc && kill_dispatch) ? NUM_ENTRIES'(1) << alloc_tag : '0);

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      retire_hit[e] = retire_tag == vcu_tag_t'(e);
      younger_than_retiring[e] = 1'b0;
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (retire_hit[e]) begin
        for (int other = 0; other < NUM_ENTRIES; other++) begin
          younger_than_retiring[other] = other != e && valid[other] &&
              stag_older(entry[e].stag, entry[other].stag);
        end
      end
    end
    for (int f = 0; f < NUM_FUS; f++) begin
      grant_unresolved[f] = 1'b0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (i_wr_req[f].tag == vcu_tag_t'(e)) begin
          grant_unresolved[f] = f != int'(FU_STORE) && o_wr_grant[f] && !(valid[e] && resolved[e]);
        end
      end
    end
  end

  a_outputs_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_disp_ready || o_ret_valid || o_ans_valid ||
      o_ans_event_valid || o_kill_valid || o_rel_valid || o_irq_accept_valid || o_flagq_settled ||
      (|o_wr_grant) || (|o_fu_ce_req) || (|o_lane_ce_req)));

  a_retire_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |->
      ((valid & ~retire_hit) == younger_than_retiring));

  a_head_steps_on_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_retires |=> head == $past(
      head_after
  ));

  // A park shows as the reserved slot rising in the next cycle
  a_head_moves_on_retire_or_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && head != $past(
      head
  ) |-> $past(
      head_retires
  ) || (reserved_valid && !$past(
      reserved_valid
  )));

  a_retire_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |-> |(retire_hit & valid &
      resolved & answered & finished & release_done));

  a_dispatch_held_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain |-> !o_disp_ready);

  a_kill_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|killed) |=> o_kill_valid && o_kill_mask == $past(
      killed
  ));

  a_kill_broadcast_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|killed) |=> !o_kill_valid);

  a_grant_resolved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_unresolved == '0);

  a_irq_hold_stops_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_hold |-> !(|wr_grant) && !retire &&
      !o_disp_ready);

  a_irq_accept_stops_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_accept_valid |-> !decide_valid);

  a_irq_hold_stops_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_hold |-> !rel_valid);

  a_err_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> &(o_err_status | ~$past(
      o_err_status
  )));
`endif

endmodule
