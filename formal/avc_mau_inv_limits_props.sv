// Memory address unit limit invariants for simulation

module avc_mau_inv_limits_props
  import avc_pkg::*;
  import avc_mau_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input mau_record_t                   i_rec        [NUM_RECORDS],
    input rec_state_t                    i_rec_state  [NUM_RECORDS],
    input logic        [NUM_RECORDS-1:0] i_start_ready,

    input logic     i_capture_valid,
    input rec_idx_t i_capture_rec,
    input logic     i_product_valid,
    input rec_idx_t i_product_rec,

    input logic                   i_walk_busy,
    input rec_idx_t               i_walk_rec,
    input logic                   i_walk_cur_valid,
    input logic                   i_walk_misaligned,
    input vaddr_t                 i_walk_addr,
    input logic     [ ELEM_W-1:0] i_walk_cur_elem,
    input logic     [FIELD_W-1:0] i_walk_cur_field,
    input logic     [   VL_W-1:0] i_walk_gen_elem,
    input piece_t                 i_walk_piece,

    input logic        [PIECE_DEPTH-1:0] i_entry_valid,
    input logic        [PIECE_DEPTH-1:0] i_entry_done,
    input piece_t                        i_entry_piece[PIECE_DEPTH],
    input logic                          i_out_valid,
    input mem_access_t                   i_out,

    input logic signed [15:0] i_stop_offset   [NUM_RECORDS],
    input logic signed [15:0] i_release_offset[NUM_RECORDS],
    input logic signed [15:0] i_stop_end      [NUM_RECORDS],
    input logic signed [15:0] i_release_end   [NUM_RECORDS],
    input logic [NUM_RECORDS-1:0] i_stop_seen,
    input logic [NUM_RECORDS-1:0] i_stop_known,
    input logic [NUM_RECORDS-1:0] i_release_seen,
    input logic [NUM_RECORDS-1:0] i_release_known,

    input logic [NUM_RECORDS-1:0] i_held,
    input logic [NUM_RECORDS-1:0] i_store,
    input logic [NUM_RECORDS-1:0] i_contiguous,
    input logic [            1:0] i_width_log2[NUM_RECORDS],
    input logic [      FIELD_W:0] i_fields    [NUM_RECORDS],
    input logic [       VL_W-1:0] i_vstart    [NUM_RECORDS],
    input logic [       VL_W-1:0] i_evl       [NUM_RECORDS],
    input logic [NUM_RECORDS-1:0] i_stop_valid,
    input logic [       VL_W-1:0] i_stop      [NUM_RECORDS],
    input logic [       VL_W-1:0] i_release   [NUM_RECORDS],
    input logic [       ELEM_W:0] i_access_hi
);

  logic shadow_fields;
  logic start_pending;
  logic limit_pipeline;
  logic walk_address;
  logic piece_offsets;
  logic out_bounds;

  avc_mau_inv_limits u_inv_limits (
      .i_rec           (i_rec),
      .i_rec_state     (i_rec_state),
      .i_start_ready   (i_start_ready),
      .i_capture_valid (i_capture_valid),
      .i_capture_rec   (i_capture_rec),
      .i_product_valid (i_product_valid),
      .i_product_rec   (i_product_rec),
      .i_walk_busy     (i_walk_busy),
      .i_walk_rec      (i_walk_rec),
      .i_walk_cur_valid(i_walk_cur_valid),
      .i_walk_misaligned(i_walk_misaligned),
      .i_walk_addr     (i_walk_addr),
      .i_walk_cur_elem (i_walk_cur_elem),
      .i_walk_cur_field(i_walk_cur_field),
      .i_walk_gen_elem (i_walk_gen_elem),
      .i_walk_piece    (i_walk_piece),
      .i_entry_valid   (i_entry_valid),
      .i_entry_done    (i_entry_done),
      .i_entry_piece   (i_entry_piece),
      .i_out_valid     (i_out_valid),
      .i_out           (i_out),
      .i_stop_offset   (i_stop_offset),
      .i_release_offset(i_release_offset),
      .i_stop_end      (i_stop_end),
      .i_release_end   (i_release_end),
      .i_stop_seen     (i_stop_seen),
      .i_stop_known    (i_stop_known),
      .i_release_seen  (i_release_seen),
      .i_release_known (i_release_known),
      .i_held          (i_held),
      .i_store         (i_store),
      .i_contiguous    (i_contiguous),
      .i_width_log2    (i_width_log2),
      .i_fields        (i_fields),
      .i_vstart        (i_vstart),
      .i_evl           (i_evl),
      .i_stop_valid    (i_stop_valid),
      .i_stop          (i_stop),
      .i_release       (i_release),
      .i_access_hi     (i_access_hi),
      .o_shadow_fields (shadow_fields),
      .o_start_pending (start_pending),
      .o_limit_pipeline(limit_pipeline),
      .o_walk_address  (walk_address),
      .o_piece_offsets (piece_offsets),
      .o_out_bounds    (out_bounds)
  );

  // Invariants that the limit proof asserts
  a_shadow_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_fields);
  a_start_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_pending);
  a_limit_pipeline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) limit_pipeline);
  a_walk_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_address);
  a_piece_offsets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) piece_offsets);
  a_out_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_bounds);

endmodule
