// Memory address unit access invariants for simulation

module avc_mau_inv_access_props
  import avc_pkg::*;
  import avc_mau_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input mau_record_t                   i_rec        [NUM_RECORDS],
    input rec_state_t                    i_rec_state  [NUM_RECORDS],
    input logic        [NUM_RECORDS-1:0] i_rec_older  [NUM_RECORDS],
    input logic        [NUM_RECORDS-1:0] i_start_ready,

    input logic     i_walk_busy,
    input rec_idx_t i_walk_rec,
    input logic     i_walk_valid,
    input rec_idx_t i_walk_oldest,

    input logic       [PIECE_DEPTH-1:0] i_entry_valid,
    input logic       [PIECE_DEPTH-1:0] i_entry_done,
    input piece_t                       i_entry_piece[PIECE_DEPTH],
    input piece_idx_t                   i_head,
    input piece_idx_t                   i_tail,
    input piece_idx_t                   i_issue,
    input logic       [  PIECE_W:0]     i_count,
    input logic                         i_out_valid,
    input mem_access_t                  i_out,
    input piece_idx_t                   i_out_index,

    input logic     [NUM_RECORDS-1:0] i_held,
    input vcu_tag_t                   i_tag    [NUM_RECORDS],
    input logic     [NUM_RECORDS-1:0] i_dead,
    input logic     [NUM_RECORDS-1:0] i_retired
);

  logic records_match;
  logic order_consistent;
  logic walk_held;
  logic queue_window;
  logic queue_records;
  logic out_entry;

  avc_mau_inv_access u_inv_access (
      .i_rec             (i_rec),
      .i_rec_state       (i_rec_state),
      .i_rec_older       (i_rec_older),
      .i_start_ready     (i_start_ready),
      .i_walk_busy       (i_walk_busy),
      .i_walk_rec        (i_walk_rec),
      .i_walk_valid      (i_walk_valid),
      .i_walk_oldest     (i_walk_oldest),
      .i_entry_valid     (i_entry_valid),
      .i_entry_done      (i_entry_done),
      .i_entry_piece     (i_entry_piece),
      .i_head            (i_head),
      .i_tail            (i_tail),
      .i_issue           (i_issue),
      .i_count           (i_count),
      .i_out_valid       (i_out_valid),
      .i_out             (i_out),
      .i_out_index       (i_out_index),
      .i_held            (i_held),
      .i_tag             (i_tag),
      .i_dead            (i_dead),
      .i_retired         (i_retired),
      .o_records_match   (records_match),
      .o_order_consistent(order_consistent),
      .o_walk_held       (walk_held),
      .o_queue_window    (queue_window),
      .o_queue_records   (queue_records),
      .o_out_entry       (out_entry)
  );

  // Invariants that the access proofs assert
  a_records_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) records_match);
  a_order_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_consistent);
  a_walk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_held);
  a_queue_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_window);
  a_queue_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_records);
  a_out_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_entry);

endmodule
