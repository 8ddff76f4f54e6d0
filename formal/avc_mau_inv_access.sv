// Access invariants of the memory address unit

module avc_mau_inv_access
  import avc_pkg::*;
  import avc_mau_pkg::*;
(
    // Records
    input mau_record_t                   i_rec        [NUM_RECORDS],
    input rec_state_t                    i_rec_state  [NUM_RECORDS],
    input logic        [NUM_RECORDS-1:0] i_rec_older  [NUM_RECORDS],
    input logic        [NUM_RECORDS-1:0] i_start_ready,

    // Walk
    input logic     i_walk_busy,
    input rec_idx_t i_walk_rec,
    input logic     i_walk_valid,
    input rec_idx_t i_walk_oldest,

    // Piece queue and access register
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

    // Shadow records
    input logic     [NUM_RECORDS-1:0] i_held,
    input vcu_tag_t                   i_tag    [NUM_RECORDS],
    input logic     [NUM_RECORDS-1:0] i_dead,
    input logic     [NUM_RECORDS-1:0] i_retired,

    output logic o_records_match,
    output logic o_order_consistent,
    output logic o_walk_held,
    output logic o_queue_window,
    output logic o_queue_records,
    output logic o_out_entry
);

  // Shadow against the records
  always_comb begin
    o_records_match = 1'b1;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (i_rec_state[r].valid && !(i_held[r] && i_tag[r] == i_rec[r].tag
          && i_dead[r] == i_rec_state[r].dead && i_retired[r] == i_rec_state[r].retired)) begin
        o_records_match = 1'b0;
      end
    end
  end

  // Exactly one of two valid records is the older
  always_comb begin
    o_order_consistent = 1'b1;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (i_rec_state[r].valid && i_rec_older[r][r]) o_order_consistent = 1'b0;
      for (int s = 0; s < NUM_RECORDS; s++) begin
        if (s != r && i_rec_state[r].valid && i_rec_state[s].valid
            && i_rec_older[r][s] == i_rec_older[s][r]) begin
          o_order_consistent = 1'b0;
        end
      end
    end
  end

  // A busy walk serves the oldest record that still walks
  assign o_walk_held = !i_walk_busy || (i_rec_state[i_walk_rec].valid
      && !i_rec_state[i_walk_rec].walk_done && i_start_ready[i_walk_rec] && i_walk_valid
      && i_walk_oldest == i_walk_rec);

  // Entries from the head up to the tail are valid and no others
  logic [PIECE_DEPTH-1:0] window;

  always_comb begin
    for (int e = 0; e < PIECE_DEPTH; e++) begin
      piece_idx_t distance;
      distance  = piece_idx_t'(e) - i_head;
      window[e] = (PIECE_W + 1)'(distance) < i_count;
    end
  end

  assign o_queue_window = i_count <= (PIECE_W + 1)'(PIECE_DEPTH)
      && i_tail == i_head + piece_idx_t'(i_count) && i_entry_valid == window;

  // Every queued piece names a valid record
  always_comb begin
    o_queue_records = 1'b1;
    for (int e = 0; e < PIECE_DEPTH; e++) begin
      if (i_entry_valid[e] && !i_rec_state[i_entry_piece[e].rec].valid) o_queue_records = 1'b0;
    end
  end

  // The held access is the queued piece just before the issue pointer
  assign o_out_entry = !i_out_valid || (i_entry_valid[i_out_index] && !i_entry_done[i_out_index]
      && i_entry_piece[i_out_index].rec == i_out.rec && i_issue == i_out_index + piece_idx_t'(1)
      && !i_rec_state[i_out.rec].dead);

endmodule
