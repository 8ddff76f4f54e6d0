// Memory address unit access invariants bound into every simulation

bind avc_mau avc_mau_inv_access_props u_inv_access_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_rec        (rec),
    .i_rec_state  (rec_state),
    .i_rec_older  (rec_older),
    .i_start_ready(u_records.start_ready_r),
    .i_walk_busy  (u_walk.busy_r),
    .i_walk_rec   (u_walk.rec_r),
    .i_walk_valid (walk_valid),
    .i_walk_oldest(walk_rec),
    .i_entry_valid(entry_valid),
    .i_entry_done (u_access.done_r),
    .i_entry_piece(entry_piece),
    .i_head       (queue_head),
    .i_tail       (push_index),
    .i_issue      (u_access.issue_r),
    .i_count      (u_access.count_r),
    .i_out_valid  (u_access.out_valid_r),
    .i_out        (u_access.out_r),
    .i_out_index  (u_access.out_index_r),
    .i_held       (u_props.u_track.held_r),
    .i_tag        (u_props.u_track.tag_r),
    .i_dead       (u_props.u_track.dead_r),
    .i_retired    (u_props.u_track.retired_r)
);
