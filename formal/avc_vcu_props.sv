// Block properties for simulation

module avc_vcu_props
  import avc_pkg::*;
// The size parameters shadow the package sizes that give their defaults.
/* verilator lint_off VARHIDDEN */
#(
    parameter int NUM_ENTRIES = avc_pkg::NUM_ENTRIES,
    parameter int VLEN = avc_pkg::VLEN,
    parameter int MAX_GROUPS = avc_pkg::MAX_GROUPS,
    parameter int MAX_ELEMS = avc_pkg::MAX_ELEMS,
    parameter int PROGRESS_BOUND = 8
)
/* verilator lint_on VARHIDDEN */
(
    input logic i_clk,
    input logic i_rst_n,

    // Ports of the block
    input logic                                    i_disp_valid,
    input dispatch_t                               i_disp,
    input logic                                    i_resolve_valid,
    input scalar_tag_t                             i_resolve_stag,
    input logic                                    i_flush_valid,
    input scalar_tag_t                             i_flush_stag,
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

    // Table state
    input logic [NUM_ENTRIES-1:0] i_valid,
    input logic [NUM_ENTRIES-1:0] i_resolved,
    input logic [NUM_ENTRIES-1:0] i_cleared,
    input logic [NUM_ENTRIES-1:0] i_settled,
    input logic [ MAX_GROUPS-1:0] i_done_groups[NUM_ENTRIES],
    input logic                   i_drain
);

  // verilator lint_off UNUSEDSIGNAL
  // The queue and report checks serve the proofs' environment only.
  logic [$clog2(NUM_ENTRIES+2)-1:0] count;
  scalar_tag_t stag[NUM_ENTRIES+1];
  logic [NUM_ENTRIES-1:0] live;
  logic [XLATE_PORTS-1:0] xlate_in_range;
  logic [XLATE_PORTS-1:0] xlate_fresh;
  logic [NUM_FUS-1:0] req_live;
  logic [NUM_FUS-1:0] req_fresh;
  logic [NUM_FUS-1:0] req_own_class;
  logic [NUM_FUS-1:0] cpl_live;
  logic [NUM_FUS-1:0] cpl_fresh;
  logic horizon_valid;
  scalar_tag_t horizon;
  logic stags_in_window;
  // verilator lint_on UNUSEDSIGNAL
  logic disp_in_order;
  logic disp_fields;
  logic tags_in_table;
  logic stags_in_span;
  logic retire_in_order;
  logic kill_in_order;
  logic room;
  logic release_below_stop;
  logic grant_behind_memory;
  logic flags_match;
  logic drain_window;
  logic idle_progress;
  logic idle_drained;

  avc_vcu_track #(
      .NUM_ENTRIES   (NUM_ENTRIES),
      .VLEN          (VLEN),
      .MAX_GROUPS    (MAX_GROUPS),
      .MAX_ELEMS     (MAX_ELEMS),
      .PROGRESS_BOUND(PROGRESS_BOUND)
  ) u_track (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_disp_valid         (i_disp_valid),
      .i_disp               (i_disp),
      .o_disp_ready         (o_disp_ready),
      .o_disp_tag           (o_disp_tag),
      .i_wr_req_valid       (i_wr_req_valid),
      .i_wr_req             (i_wr_req),
      .o_wr_grant           (o_wr_grant),
      .o_wr_elem_limit      (o_wr_elem_limit),
      .i_cpl_valid          (i_cpl_valid),
      .i_cpl                (i_cpl),
      .i_xlate_valid        (i_xlate_valid),
      .i_xlate              (i_xlate),
      .o_ans_event_valid    (o_ans_event_valid),
      .o_ans_event          (o_ans_event),
      .o_ret_valid          (o_ret_valid),
      .o_ret                (o_ret),
      .o_kill_valid         (o_kill_valid),
      .o_kill_mask          (o_kill_mask),
      .o_rel_valid          (o_rel_valid),
      .o_rel                (o_rel),
      .o_irq_accept_valid   (o_irq_accept_valid),
      .o_irq_accept         (o_irq_accept),
      .i_resolve_valid      (i_resolve_valid),
      .i_resolve_stag       (i_resolve_stag),
      .i_flush_valid        (i_flush_valid),
      .i_flush_stag         (i_flush_stag),
      .i_window             ('0),
      .i_valid              (i_valid),
      .i_resolved           (i_resolved),
      .i_cleared            (i_cleared),
      .i_settled            (i_settled),
      .i_done_groups        (i_done_groups),
      .i_drain              (i_drain),
      .o_count              (count),
      .o_stag               (stag),
      .o_live               (live),
      .o_xlate_in_range     (xlate_in_range),
      .o_xlate_fresh        (xlate_fresh),
      .o_req_live           (req_live),
      .o_req_fresh          (req_fresh),
      .o_req_own_class      (req_own_class),
      .o_cpl_live           (cpl_live),
      .o_cpl_fresh          (cpl_fresh),
      .o_horizon_valid      (horizon_valid),
      .o_horizon            (horizon),
      .o_disp_in_order      (disp_in_order),
      .o_disp_fields        (disp_fields),
      .o_tags_in_table      (tags_in_table),
      .o_stags_in_span      (stags_in_span),
      .o_stags_in_window    (stags_in_window),
      .o_retire_in_order    (retire_in_order),
      .o_kill_in_order      (kill_in_order),
      .o_room               (room),
      .o_release_below_stop (release_below_stop),
      .o_grant_behind_memory(grant_behind_memory),
      .o_flags_match        (flags_match),
      .o_drain_window       (drain_window),
      .o_idle_progress      (idle_progress),
      .o_idle_drained       (idle_drained)
  );

  // Rules of the scalar core that the proofs assume
  // These fire on the testbench, not the design, and hold the proofs' environment to the ports.
  p_disp_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_valid |-> disp_in_order);

  p_disp_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) disp_fields);

  p_tags_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tags_in_table);

  p_stags_in_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stags_in_span);

  // Rule of the FUs that the proofs assume
  p_fu_own_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_req_valid & req_live & ~req_own_class) == '0);

  // Properties of the block
  p_retire_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid |-> retire_in_order);

  p_kill_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kill_valid |-> kill_in_order);

  p_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_valid && o_disp_ready |-> room);

  p_release_below_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_below_stop);

  p_grant_behind_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|o_wr_grant) |-> grant_behind_memory);

  p_flags_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid |-> flags_match);

  p_drain_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_window);

  p_idle_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_progress);

  p_idle_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_drained);

endmodule
