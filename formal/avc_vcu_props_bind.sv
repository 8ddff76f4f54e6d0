// Block properties bound into every simulation

bind avc_vcu avc_vcu_props #(
    .NUM_ENTRIES(NUM_ENTRIES),
    .VLEN       (VLEN),
    .MAX_GROUPS (MAX_GROUPS),
    .MAX_ELEMS  (MAX_ELEMS)
) u_props (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_disp_valid      (i_disp_valid),
    .i_disp            (i_disp),
    .o_disp_ready      (o_disp_ready),
    .o_disp_tag        (o_disp_tag),
    .i_wr_req_valid    (i_wr_req_valid),
    .i_wr_req          (i_wr_req),
    .o_wr_grant        (o_wr_grant),
    .o_wr_elem_limit   (o_wr_elem_limit),
    .i_cpl_valid       (i_cpl_valid),
    .i_cpl             (i_cpl),
    .i_xlate_valid     (i_xlate_valid),
    .i_xlate           (i_xlate),
    .o_ans_event_valid (o_ans_event_valid),
    .o_ans_event       (o_ans_event),
    .o_ret_valid       (o_ret_valid),
    .o_ret             (o_ret),
    .o_kill_valid      (o_kill_valid),
    .o_kill_mask       (o_kill_mask),
    .o_rel_valid       (o_rel_valid),
    .o_rel             (o_rel),
    .o_irq_accept_valid(o_irq_accept_valid),
    .o_irq_accept      (o_irq_accept),
    .i_valid           (valid),
    .i_resolved        (resolved),
    .i_cleared         (cleared),
    .i_settled         (settled),
    .i_done_groups     (done_groups),
    .i_drain           (drain)
);
