// Memory address unit access invariants for simulation

module avc_mau_inv_access_props
  import avc_pkg::*;
  import avc_mau_pkg::*;
#(
    parameter int WALK_BYTES = VLEN,
    parameter int WORDS      = WALK_BYTES / BLOCK_BYTES + 1,
    parameter int WORD_W     = $clog2(WORDS),
    parameter int REMAIN_W   = $clog2(WALK_BYTES + 1),
    parameter int SEG_OFF_W  = $clog2(BLOCK_BYTES * 2 + 1),
    parameter int SEG_VEC_W  = WALK_BYTES + BLOCK_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,

    input mau_record_t                   i_rec             [NUM_RECORDS],
    input rec_state_t                    i_rec_state       [NUM_RECORDS],
    input logic        [NUM_RECORDS-1:0] i_rec_older       [NUM_RECORDS],
    input logic        [NUM_RECORDS-1:0] i_start_ready,
    input logic                          i_walk_busy,
    input rec_idx_t                      i_walk_rec,
    input logic                          i_walk_valid,
    input rec_idx_t                      i_walk_oldest,
    input logic                          i_walk_cur_valid,
    input piece_t                        i_walk_piece,
    input logic        [     ELEM_W-1:0] i_walk_cur_elem,
    input logic        [    FIELD_W-1:0] i_walk_cur_field,
    input logic        [    BLOCK_W-1:0] i_walk_offset,
    input logic                          i_walk_misaligned,
    input logic        [  SEG_OFF_W-1:0] i_walk_seg_off,
    input logic        [  BLOCK_BYTES:0] i_walk_seg_word,
    input logic        [  SEG_VEC_W-1:0] i_walk_seg,
    input logic        [     WORD_W-1:0] i_walk_word,
    input logic        [   REMAIN_W-1:0] i_walk_remain,
    input logic        [       VL_W-1:0] i_walk_gen_elem,
    input logic        [       VL_W-1:0] i_walk_gen_left,
    input logic                          i_walk_prep,
    input logic        [   REMAIN_W-1:0] i_walk_prep_offset,
    input logic        [PIECE_DEPTH-1:0] i_entry_valid,
    input logic        [PIECE_DEPTH-1:0] i_entry_done,
    input piece_t                        i_entry_piece     [PIECE_DEPTH],
    input piece_idx_t                    i_head,
    input piece_idx_t                    i_tail,
    input piece_idx_t                    i_issue,
    input logic        [      PIECE_W:0] i_count,
    input logic                          i_out_valid,
    input mem_access_t                   i_out,
    input piece_idx_t                    i_out_index,
    input logic        [NUM_RECORDS-1:0] i_held,
    input vcu_tag_t                      i_tag             [NUM_RECORDS],
    input logic        [NUM_RECORDS-1:0] i_dead,
    input logic        [NUM_RECORDS-1:0] i_retired,
    input logic        [NUM_RECORDS-1:0] i_issued_valid,
    input logic        [     ELEM_W-1:0] i_last_elem       [NUM_RECORDS],
    input logic        [    FIELD_W-1:0] i_last_field      [NUM_RECORDS],
    input logic        [NUM_RECORDS-1:0] i_passed,
    input logic        [NUM_RECORDS-1:0] i_shadow_older    [NUM_RECORDS]
);

  logic records_match;
  logic order_consistent;
  logic walk_held;
  logic queue_window;
  logic queue_records;
  logic out_entry;
  logic older_match;
  logic walk_cursor;
  logic walk_ahead;
  logic queue_sorted;
  logic issue_split;
  logic pending_after_issued;
  logic unwalked_empty;
  logic younger_waits;
  logic passed_done;

  avc_mau_inv_access u_inv_access (
      .i_rec(i_rec),
      .i_rec_state(i_rec_state),
      .i_rec_older(i_rec_older),
      .i_start_ready(i_start_ready),
      .i_walk_busy(i_walk_busy),
      .i_walk_rec(i_walk_rec),
      .i_walk_valid(i_walk_valid),
      .i_walk_oldest(i_walk_oldest),
      .i_walk_cur_valid(i_walk_cur_valid),
      .i_walk_piece(i_walk_piece),
      .i_walk_cur_elem(i_walk_cur_elem),
      .i_walk_cur_field(i_walk_cur_field),
      .i_walk_offset(i_walk_offset),
      .i_walk_misaligned(i_walk_misaligned),
      .i_walk_seg_off(i_walk_seg_off),
      .i_walk_seg_word(i_walk_seg_word),
      .i_walk_seg(i_walk_seg),
      .i_walk_word(i_walk_word),
      .i_walk_remain(i_walk_remain),
      .i_walk_gen_elem(i_walk_gen_elem),
      .i_walk_gen_left(i_walk_gen_left),
      .i_walk_prep(i_walk_prep),
      .i_walk_prep_offset(i_walk_prep_offset),
      .i_entry_valid(i_entry_valid),
      .i_entry_done(i_entry_done),
      .i_entry_piece(i_entry_piece),
      .i_head(i_head),
      .i_tail(i_tail),
      .i_issue(i_issue),
      .i_count(i_count),
      .i_out_valid(i_out_valid),
      .i_out(i_out),
      .i_out_index(i_out_index),
      .i_held(i_held),
      .i_tag(i_tag),
      .i_dead(i_dead),
      .i_retired(i_retired),
      .i_issued_valid(i_issued_valid),
      .i_last_elem(i_last_elem),
      .i_last_field(i_last_field),
      .i_passed(i_passed),
      .i_shadow_older(i_shadow_older),
      .o_records_match(records_match),
      .o_order_consistent(order_consistent),
      .o_walk_held(walk_held),
      .o_queue_window(queue_window),
      .o_queue_records(queue_records),
      .o_out_entry(out_entry),
      .o_older_match(older_match),
      .o_walk_cursor(walk_cursor),
      .o_walk_ahead(walk_ahead),
      .o_queue_sorted(queue_sorted),
      .o_issue_split(issue_split),
      .o_pending_after_issued(pending_after_issued),
      .o_unwalked_empty(unwalked_empty),
      .o_younger_waits(younger_waits),
      .o_passed_done(passed_done)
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
  a_older_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) older_match);
  a_walk_cursor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_cursor);
  a_walk_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_ahead);
  a_queue_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_sorted);
  a_issue_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_split);
  a_pending_after_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_after_issued);
  a_unwalked_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unwalked_empty);
  a_younger_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) younger_waits);
  a_passed_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_done);

endmodule
