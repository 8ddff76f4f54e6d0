// Access invariants of the memory address unit

module avc_mau_inv_access
  import avc_pkg::*;
  import avc_mau_pkg::*;
#(
    // Sizes of the walk's cursor, as the walk derives them
    parameter int WALK_BYTES = VLEN,
    parameter int WORDS      = WALK_BYTES / BLOCK_BYTES + 1,
    parameter int WORD_W     = $clog2(WORDS),
    parameter int REMAIN_W   = $clog2(WALK_BYTES + 1),
    parameter int SEG_OFF_W  = $clog2(BLOCK_BYTES * 2 + 1),
    parameter int SEG_VEC_W  = WALK_BYTES + BLOCK_BYTES
) (
    // Records
    input mau_record_t                   i_rec        [NUM_RECORDS],
    input rec_state_t                    i_rec_state  [NUM_RECORDS],
    input logic        [NUM_RECORDS-1:0] i_rec_older  [NUM_RECORDS],
    input logic        [NUM_RECORDS-1:0] i_start_ready,

    // Walk
    input logic                     i_walk_busy,
    input rec_idx_t                 i_walk_rec,
    input logic                     i_walk_valid,
    input rec_idx_t                 i_walk_oldest,
    input logic                     i_walk_cur_valid,
    input piece_t                   i_walk_piece,
    input logic     [   ELEM_W-1:0] i_walk_cur_elem,
    input logic     [  FIELD_W-1:0] i_walk_cur_field,
    input logic     [  BLOCK_W-1:0] i_walk_offset,
    input logic                     i_walk_misaligned,
    input logic     [SEG_OFF_W-1:0] i_walk_seg_off,
    input logic     [BLOCK_BYTES:0] i_walk_seg_word,
    input logic     [SEG_VEC_W-1:0] i_walk_seg,
    input logic     [   WORD_W-1:0] i_walk_word,
    input logic     [ REMAIN_W-1:0] i_walk_remain,
    input logic     [     VL_W-1:0] i_walk_gen_elem,
    input logic     [     VL_W-1:0] i_walk_gen_left,
    input logic                     i_walk_prep,
    input logic     [ REMAIN_W-1:0] i_walk_prep_offset,

    // Piece queue and access register
    input logic        [PIECE_DEPTH-1:0] i_entry_valid,
    input logic        [PIECE_DEPTH-1:0] i_entry_done,
    input piece_t                        i_entry_piece[PIECE_DEPTH],
    input piece_idx_t                    i_head,
    input piece_idx_t                    i_tail,
    input piece_idx_t                    i_issue,
    input logic        [      PIECE_W:0] i_count,
    input logic                          i_out_valid,
    input mem_access_t                   i_out,
    input piece_idx_t                    i_out_index,

    // Shadow records
    input logic     [NUM_RECORDS-1:0] i_held,
    input vcu_tag_t                   i_tag         [NUM_RECORDS],
    input logic     [NUM_RECORDS-1:0] i_dead,
    input logic     [NUM_RECORDS-1:0] i_retired,
    input logic     [NUM_RECORDS-1:0] i_issued_valid,
    input logic     [     ELEM_W-1:0] i_last_elem   [NUM_RECORDS],
    input logic     [    FIELD_W-1:0] i_last_field  [NUM_RECORDS],
    input logic     [NUM_RECORDS-1:0] i_passed,
    input logic     [NUM_RECORDS-1:0] i_shadow_older[NUM_RECORDS],

    output logic o_records_match,
    output logic o_order_consistent,
    output logic o_walk_held,
    output logic o_queue_window,
    output logic o_queue_records,
    output logic o_out_entry,
    output logic o_older_match,
    output logic o_walk_cursor,
    output logic o_walk_ahead,
    output logic o_queue_sorted,
    output logic o_issue_split,
    output logic o_pending_after_issued,
    output logic o_unwalked_empty,
    output logic o_younger_waits,
    output logic o_passed_done
);

  localparam int KEY_W = ELEM_W + FIELD_W;

  typedef logic [KEY_W-1:0] key_t;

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
    o_older_match = 1'b1;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (i_rec_state[r].valid && i_rec_older[r][r]) o_order_consistent = 1'b0;
      for (int s = 0; s < NUM_RECORDS; s++) begin
        if (s != r && i_rec_state[r].valid && i_rec_state[s].valid
            && i_rec_older[r][s] == i_rec_older[s][r]) begin
          o_order_consistent = 1'b0;
        end
        if (i_rec_state[r].valid && i_rec_state[s].valid
            && i_shadow_older[r][s] != i_rec_older[r][s]) begin
          o_older_match = 1'b0;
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
  piece_idx_t position[PIECE_DEPTH];
  piece_idx_t issue_position;

  always_comb begin
    for (int e = 0; e < PIECE_DEPTH; e++) begin
      position[e] = piece_idx_t'(e) - i_head;
      window[e]   = (PIECE_W + 1)'(position[e]) < i_count;
    end
    issue_position = i_issue - i_head;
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
      && !i_rec_state[i_out.rec].dead && i_entry_piece[i_out_index].lookup
      && i_entry_piece[i_out_index].fault_elem == i_out.elem
      && i_entry_piece[i_out_index].field == i_out.field);

  // Entries behind the issue pointer have left, but for the held access
  // A full queue whose issue pointer is back at the head has either issued all or none.
  logic [PIECE_DEPTH-1:0] out_onehot;
  logic wrapped;

  always_comb begin
    out_onehot = '0;
    if (i_out_valid) out_onehot[i_out_index] = 1'b1;
    wrapped = i_count == (PIECE_W + 1)'(PIECE_DEPTH) && i_issue == i_head;
    o_issue_split = (PIECE_W + 1)'(issue_position) <= i_count;
    for (int e = 0; e < PIECE_DEPTH; e++) begin
      if (!wrapped && i_entry_valid[e]
          && (position[e] < issue_position) != (i_entry_done[e] || out_onehot[e])) begin
        o_issue_split = 1'b0;
      end
    end
    if (wrapped && (i_entry_done | out_onehot) != '1 && !(i_entry_done == '0 && !i_out_valid)) begin
      o_issue_split = 1'b0;
    end
  end

  // Shape of the walking record
  // The cursor rules below hold for unmasked, non-indexed records, which are the shapes of the
  // access proofs.
  mau_record_t walk_record;
  logic walk_contiguous;
  logic walk_simple;
  eew_e walk_eew;
  logic [FIELD_W-1:0] walk_nf_m1;
  logic [FIELD_W:0] walk_fields;
  logic [BLOCK_W:0] walk_size;
  logic [BLOCK_W+1:0] walk_seg_bytes;

  always_comb begin
    walk_record = i_rec[i_walk_rec];
    walk_contiguous = walk_record.mem_mode == MEM_UNIT || walk_record.mem_mode == MEM_FOF
        || walk_record.mem_mode == MEM_WHOLE || walk_record.mem_mode == MEM_MASK;
    walk_eew = walk_record.mem_mode == MEM_MASK ? EEW_8 : walk_record.eew;
    walk_nf_m1 = (walk_record.mem_mode == MEM_WHOLE || walk_record.mem_mode == MEM_MASK) ? '0
        : walk_record.nf_m1;
    walk_fields = (FIELD_W + 1)'(walk_nf_m1) + 1'b1;
    walk_size = (BLOCK_W + 1)'(1) << walk_eew;
    walk_seg_bytes = (BLOCK_W + 2)'(walk_fields) << walk_eew;
    walk_simple = !walk_record.masked && walk_record.mem_mode != MEM_INDEXED;
  end

  // Segment starts of the walking shape, from byte 0 of the aligned vector
  logic [WALK_BYTES:0] shape_starts;

  always_comb begin
    shape_starts = '0;
    for (int fields = 1; fields <= 2 ** FIELD_W; fields++) begin
      for (int width = 0; width < 4; width++) begin
        if (walk_nf_m1 == FIELD_W'(fields - 1) && walk_eew == eew_e'(width)) begin
          for (int b = 0; b <= WALK_BYTES; b++) shape_starts[b] = (b % (fields << width)) == 0;
        end
      end
    end
  end

  // Cursor of a simple walk
  // A contiguous cursor sits on a field boundary and its remaining bytes are the fields left.
  // Its segment vector is the shape's starts placed at the record's base, which lies below the
  // first block, and its segment word is that vector's slice at the cursor's word.
  logic walk_aligned;
  int walk_position;
  int walk_base;
  int walk_end;
  logic [SEG_VEC_W:0] seg_view;
  logic [BLOCK_BYTES:0] seg_slice;

  always_comb begin
    walk_aligned = (i_walk_offset & BLOCK_W'(walk_size - 1'b1)) == '0;
    walk_position = 32'(i_walk_word) * BLOCK_BYTES + 32'(i_walk_offset);
    walk_base = walk_position - 32'(i_walk_cur_elem) * 32'(walk_seg_bytes)
        - (32'(i_walk_cur_field) << walk_eew);
    walk_end = walk_position + 32'(i_walk_remain);
    seg_view = {1'b0, i_walk_seg};
    seg_slice = '0;
    for (int w = 0; w < WORDS; w++) begin
      if (i_walk_word == WORD_W'(w)) seg_slice = seg_view[w*BLOCK_BYTES+:BLOCK_BYTES+1];
    end
  end

  always_comb begin
    o_walk_cursor = 1'b1;
    if (i_walk_busy && i_walk_cur_valid && walk_simple && walk_contiguous && !i_walk_misaligned) begin
      if (!(walk_aligned && (FIELD_W + 1)'(i_walk_cur_field) < walk_fields
          && 32'(i_walk_remain) == ((32'(walk_record.evl) - 32'(i_walk_cur_elem))
          * 32'(walk_fields) - 32'(i_walk_cur_field)) << walk_eew
          && walk_base >= 0 && walk_base < BLOCK_BYTES && walk_end < SEG_VEC_W
          && i_walk_seg == SEG_VEC_W'(shape_starts) << walk_base
          && i_walk_seg_word == seg_slice)) begin
        o_walk_cursor = 1'b0;
      end
    end
    if (i_walk_prep && !(i_walk_busy && walk_contiguous && !i_walk_cur_valid)) begin
      o_walk_cursor = 1'b0;
    end
    if (i_walk_busy && !walk_contiguous && (i_walk_gen_elem > walk_record.evl
        || i_walk_gen_left != walk_record.evl - i_walk_gen_elem)) begin
      o_walk_cursor = 1'b0;
    end
    if (i_walk_busy && i_walk_prep && walk_simple && walk_contiguous && 32'(i_walk_prep_offset)
        != (32'(walk_record.vstart) * 32'(walk_fields)) << walk_eew) begin
      o_walk_cursor = 1'b0;
    end
    if (i_walk_busy && i_walk_cur_valid && walk_simple && !walk_contiguous) begin
      if (!((i_walk_seg_off & SEG_OFF_W'(walk_size - 1'b1)) == '0
          && 32'(i_walk_seg_off) < 32'(walk_seg_bytes)
          && (i_walk_seg_off == '0 || i_walk_offset == '0)
          && VL_W'(i_walk_cur_elem) + 1'b1 == i_walk_gen_elem)) begin
        o_walk_cursor = 1'b0;
      end
    end
  end

  // The walk's next piece lies above every queued piece and the last access of its record
  key_t walk_key;
  key_t entry_key[PIECE_DEPTH];
  key_t last_key [NUM_RECORDS];

  always_comb begin
    walk_key = {i_walk_piece.fault_elem, i_walk_piece.field};
    for (int e = 0; e < PIECE_DEPTH; e++) begin
      entry_key[e] = {i_entry_piece[e].fault_elem, i_entry_piece[e].field};
    end
    for (int r = 0; r < NUM_RECORDS; r++) last_key[r] = {i_last_elem[r], i_last_field[r]};
  end

  always_comb begin
    o_walk_ahead = 1'b1;
    if (i_walk_busy && walk_simple) begin
      for (int e = 0; e < PIECE_DEPTH; e++) begin
        if (i_entry_valid[e] && i_entry_piece[e].lookup && i_entry_piece[e].rec == i_walk_rec) begin
          if (i_walk_cur_valid && entry_key[e] >= walk_key) o_walk_ahead = 1'b0;
          if (!walk_contiguous && VL_W'(i_entry_piece[e].fault_elem) >= i_walk_gen_elem) begin
            o_walk_ahead = 1'b0;
          end
          if (walk_contiguous && !i_walk_cur_valid) o_walk_ahead = 1'b0;
        end
      end
      if (i_issued_valid[i_walk_rec]) begin
        if (i_walk_cur_valid && last_key[i_walk_rec] >= walk_key) o_walk_ahead = 1'b0;
        if (!walk_contiguous && VL_W'(i_last_elem[i_walk_rec]) >= i_walk_gen_elem) begin
          o_walk_ahead = 1'b0;
        end
        if (walk_contiguous && !i_walk_cur_valid) o_walk_ahead = 1'b0;
      end
    end
  end

  // Pieces of one record queue in rising order, and records in program order
  always_comb begin
    o_queue_sorted = 1'b1;
    for (int a = 0; a < PIECE_DEPTH; a++) begin
      for (int b = 0; b < PIECE_DEPTH; b++) begin
        if (i_entry_valid[a] && i_entry_valid[b] && position[a] < position[b]) begin
          if (i_entry_piece[a].rec == i_entry_piece[b].rec && i_entry_piece[a].lookup
              && i_entry_piece[b].lookup && entry_key[a] >= entry_key[b]) begin
            o_queue_sorted = 1'b0;
          end
          if (i_entry_piece[a].rec != i_entry_piece[b].rec
              && !i_rec_older[i_entry_piece[b].rec][i_entry_piece[a].rec]) begin
            o_queue_sorted = 1'b0;
          end
        end
      end
      if (i_walk_busy && i_entry_valid[a] && i_entry_piece[a].rec != i_walk_rec
          && !i_rec_older[i_walk_rec][i_entry_piece[a].rec]) begin
        o_queue_sorted = 1'b0;
      end
    end
  end

  // Pieces still to leave lie above the last access of their record
  always_comb begin
    o_pending_after_issued = 1'b1;
    for (int e = 0; e < PIECE_DEPTH; e++) begin
      if (i_entry_valid[e] && !i_entry_done[e] && i_entry_piece[e].lookup
          && i_issued_valid[i_entry_piece[e].rec]
          && entry_key[e] <= last_key[i_entry_piece[e].rec]) begin
        o_pending_after_issued = 1'b0;
      end
    end
  end

  // A record that the walk has not reached has nothing queued or issued
  // A younger record waits for it, and a record passed by a younger access has nothing left.
  logic [NUM_RECORDS-1:0] queued;
  logic [NUM_RECORDS-1:0] pending;

  always_comb begin
    queued  = '0;
    pending = '0;
    for (int e = 0; e < PIECE_DEPTH; e++) begin
      if (i_entry_valid[e]) queued[i_entry_piece[e].rec] = 1'b1;
      if (i_entry_valid[e] && !i_entry_done[e]) pending[i_entry_piece[e].rec] = 1'b1;
    end
  end

  always_comb begin
    o_unwalked_empty = 1'b1;
    o_younger_waits = 1'b1;
    o_passed_done = 1'b1;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (i_rec_state[r].valid && !i_rec_state[r].walk_done && !(i_walk_busy && i_walk_rec == r)
          && (queued[r] || i_issued_valid[r])) begin
        o_unwalked_empty = 1'b0;
      end
      if (i_rec_state[r].valid && i_passed[r] && (pending[r] || !i_rec_state[r].walk_done)) begin
        o_passed_done = 1'b0;
      end
      for (int s = 0; s < NUM_RECORDS; s++) begin
        if (s != r && i_rec_state[r].valid && i_rec_state[s].valid && i_rec_older[s][r]
            && !i_rec_state[r].walk_done
            && (queued[s] || i_issued_valid[s] || (i_walk_busy && i_walk_rec == s))) begin
          o_younger_waits = 1'b0;
        end
      end
    end
  end

endmodule
