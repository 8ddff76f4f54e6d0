// Report invariants bound into every simulation

bind avc_mau avc_mau_inv_report u_inv_report (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_held         (u_props.u_track.held_r),
    .i_tag          (u_props.u_track.tag_r),
    .i_retired      (u_props.u_track.retired_r),
    .i_dead         (u_props.u_track.dead_r),
    .i_stop_valid   (u_props.u_track.stop_valid_r),
    .i_stop         (u_props.u_track.stop_r),
    .i_rec          (rec),
    .i_rec_state    (rec_state),
    .i_rec_older    (rec_older),
    .i_walk_valid   (walk_valid),
    .i_walk_rec     (walk_rec),
    .i_walk_busy    (u_walk.busy_r),
    .i_walk_busy_rec(u_walk.rec_r),
    .i_queue_head   (u_access.head_r),
    .i_queue_tail   (u_access.tail_r),
    .i_queue_count  (u_access.count_r),
    .i_entry_valid  (entry_valid),
    .i_entry_piece  (entry_piece),
    .i_report_owed  (report_owed),
    .i_report_valid (u_report.report_valid_r),
    .i_report_rec   (u_report.report_rec_r),
    .i_report       (o_xlate)
);
