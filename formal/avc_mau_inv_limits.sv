// Access limit invariants of the memory address unit

module avc_mau_inv_limits
  import avc_pkg::*;
  import avc_mau_pkg::*;
(
    // Records
    input mau_record_t                   i_rec        [NUM_RECORDS],
    input rec_state_t                    i_rec_state  [NUM_RECORDS],
    input logic        [NUM_RECORDS-1:0] i_start_ready,

    // Late start address
    input logic     i_capture_valid,
    input rec_idx_t i_capture_rec,
    input logic     i_product_valid,
    input rec_idx_t i_product_rec,

    // Walk
    input logic                  i_walk_busy,
    input rec_idx_t              i_walk_rec,
    input logic                  i_walk_cur_valid,
    input logic                  i_walk_misaligned,
    input vaddr_t                i_walk_addr,
    input logic     [ELEM_W-1:0] i_walk_cur_elem,
    input logic     [FIELD_W-1:0] i_walk_cur_field,
    input logic     [  VL_W-1:0] i_walk_gen_elem,
    input piece_t                i_walk_piece,

    // Piece queue and access register
    input logic        [PIECE_DEPTH-1:0] i_entry_valid,
    input logic        [PIECE_DEPTH-1:0] i_entry_done,
    input piece_t                        i_entry_piece   [PIECE_DEPTH],
    input logic                          i_out_valid,
    input mem_access_t                   i_out,

    // Limit pipeline of the access unit
    input logic signed [15:0] i_stop_offset   [NUM_RECORDS],
    input logic signed [15:0] i_release_offset[NUM_RECORDS],
    input logic signed [15:0] i_stop_end      [NUM_RECORDS],
    input logic signed [15:0] i_release_end   [NUM_RECORDS],
    input logic [NUM_RECORDS-1:0] i_stop_seen,
    input logic [NUM_RECORDS-1:0] i_stop_known,
    input logic [NUM_RECORDS-1:0] i_release_seen,
    input logic [NUM_RECORDS-1:0] i_release_known,

    // Shadow records
    input logic [NUM_RECORDS-1:0] i_held,
    input logic [NUM_RECORDS-1:0] i_store,
    input logic [NUM_RECORDS-1:0] i_contiguous,
    input logic [          1:0] i_width_log2[NUM_RECORDS],
    input logic [      FIELD_W:0] i_fields   [NUM_RECORDS],
    input logic [       VL_W-1:0] i_vstart   [NUM_RECORDS],
    input logic [       VL_W-1:0] i_evl      [NUM_RECORDS],
    input logic [NUM_RECORDS-1:0] i_stop_valid,
    input logic [       VL_W-1:0] i_stop     [NUM_RECORDS],
    input logic [       VL_W-1:0] i_release  [NUM_RECORDS],
    input logic [       ELEM_W:0] i_access_hi,

    output logic o_shadow_fields,
    output logic o_start_pending,
    output logic o_limit_pipeline,
    output logic o_walk_address,
    output logic o_piece_offsets,
    output logic o_out_bounds
);

  typedef logic signed [15:0] offset_t;

  function automatic logic contiguous(mem_mode_e mode);
    return mode == MEM_UNIT || mode == MEM_FOF || mode == MEM_WHOLE || mode == MEM_MASK;
  endfunction

  // Fields and element width as the walk and the access unit read them
  function automatic logic [FIELD_W:0] shape_fields(mau_record_t record);
    return (record.mem_mode == MEM_WHOLE || record.mem_mode == MEM_MASK) ? (FIELD_W + 1)'(1)
        : (FIELD_W + 1)'(record.nf_m1) + (FIELD_W + 1)'(1);
  endfunction

  function automatic logic [1:0] shape_width(mau_record_t record);
    return record.mem_mode == MEM_MASK ? 2'd0 : 2'(record.eew);
  endfunction

  // Bytes of a count of elements
  // The product is built from shifts, because the field count has only four bits and a full
  // multiply slows the solver down.
  function automatic offset_t span(offset_t count, mau_record_t record);
    logic [FIELD_W:0] fields;
    offset_t sum;
    fields = shape_fields(record);
    sum = '0;
    for (int bit_index = 0; bit_index <= FIELD_W; bit_index++) begin
      if (fields[bit_index]) sum = sum + (count <<< bit_index);
    end
    return sum <<< shape_width(record);
  endfunction

  // Byte offset of an element limit from the record start
  function automatic offset_t limit_offset(mau_record_t record, logic [VL_W-1:0] limit);
    logic [VL_W-1:0] count;
    count = limit > VL_W'(record.vstart) ? limit - VL_W'(record.vstart) : '0;
    return span(offset_t'(count), record);
  endfunction

  // Byte offset of a field from the record start
  function automatic offset_t field_offset(mau_record_t record, logic [ELEM_W-1:0] elem,
                                           logic [FIELD_W-1:0] field);
    return span(offset_t'(elem) - offset_t'(record.vstart), record)
        + (offset_t'(field) <<< shape_width(record));
  endfunction

  // Records with work in the walk, the queue or the access register
  logic [NUM_RECORDS-1:0] active;

  always_comb begin
    active = '0;
    if (i_walk_busy) active[i_walk_rec] = 1'b1;
    for (int e = 0; e < PIECE_DEPTH; e++) begin
      if (i_entry_valid[e]) active[i_entry_piece[e].rec] = 1'b1;
    end
    if (i_out_valid) active[i_out.rec] = 1'b1;
  end

  // Shadow fields against the records
  always_comb begin
    o_shadow_fields = 1'b1;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (i_rec_state[r].valid && !(i_held[r] && i_store[r] == i_rec[r].store
          && i_contiguous[r] == contiguous(i_rec[r].mem_mode)
          && i_width_log2[r] == 2'(i_rec[r].eew)
          && i_fields[r] == (FIELD_W + 1)'(i_rec[r].nf_m1) + 1'b1
          && i_vstart[r] == VL_W'(i_rec[r].vstart) && i_evl[r] == i_rec[r].evl
          && i_stop_valid[r] == i_rec_state[r].stop_valid
          && (!i_stop_valid[r] || i_stop[r] == i_rec_state[r].stop)
          && i_release[r] == i_rec_state[r].release_limit)) begin
        o_shadow_fields = 1'b0;
      end
    end
  end

  // Start writes go to waiting records, and records with work have their start
  always_comb begin
    o_start_pending = 1'b1;
    if (i_capture_valid && !(i_rec_state[i_capture_rec].valid
        && !i_rec_state[i_capture_rec].walk_done && !i_start_ready[i_capture_rec])) begin
      o_start_pending = 1'b0;
    end
    if (i_product_valid && !(i_rec_state[i_product_rec].valid
        && !i_start_ready[i_product_rec])) begin
      o_start_pending = 1'b0;
    end
    if (i_capture_valid && i_product_valid && i_capture_rec == i_product_rec) begin
      o_start_pending = 1'b0;
    end
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (active[r] && !(i_rec_state[r].valid && i_start_ready[r])) o_start_pending = 1'b0;
    end
  end

  // Stop and release offsets two stages behind the record state
  always_comb begin
    o_limit_pipeline = 1'b1;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      offset_t start_low;
      offset_t release_span;
      start_low = offset_t'(i_rec[r].start[15:0]);
      release_span = offset_t'(i_release_end[r]) - start_low;
      if (i_rec_state[r].valid && i_stop_seen[r] && !(i_rec_state[r].stop_valid
          && offset_t'(i_stop_offset[r]) == limit_offset(i_rec[r], i_rec_state[r].stop))) begin
        o_limit_pipeline = 1'b0;
      end
      if (i_rec_state[r].valid && i_release_seen[r] && !(offset_t'(i_release_offset[r]) >= 0
          && offset_t'(i_release_offset[r])
          <= limit_offset(i_rec[r], i_rec_state[r].release_limit))) begin
        o_limit_pipeline = 1'b0;
      end
      if (active[r] && i_stop_known[r] && !(i_stop_seen[r]
          && offset_t'(i_stop_end[r]) == start_low + offset_t'(i_stop_offset[r]))) begin
        o_limit_pipeline = 1'b0;
      end
      if (active[r] && i_release_known[r] && !(i_release_seen[r] && release_span >= 0
          && release_span <= offset_t'(i_release_offset[r]))) begin
        o_limit_pipeline = 1'b0;
      end
    end
  end

  // Byte offsets of a piece from its record start
  // The rules hold for unmasked, non-indexed records, which are the shapes of the access proofs.
  function automatic logic piece_fits(piece_t piece, mau_record_t record);
    logic [1:0] width;
    offset_t distance;
    logic [BLOCK_W-1:0] byte_lo;
    logic [BLOCK_W-1:0] byte_hi;
    logic fits;
    width = shape_width(record);
    distance = offset_t'({piece.block[15-BLOCK_W:0], BLOCK_W'(0)}) - offset_t'(record.start[15:0]);
    byte_lo = '0;
    byte_hi = '0;
    for (int b = BLOCK_BYTES - 1; b >= 0; b--) if (piece.bytes[b]) byte_lo = BLOCK_W'(b);
    for (int b = 0; b < BLOCK_BYTES; b++) if (piece.bytes[b]) byte_hi = BLOCK_W'(b);
    fits = piece.store == record.store;
    if (piece.lookup && !record.masked && record.mem_mode != MEM_INDEXED) begin
      if (contiguous(record.mem_mode)) begin
        if (!(piece.bytes != '0 && VL_W'(piece.fault_elem) >= VL_W'(record.vstart)
            && (FIELD_W + 1)'(piece.field) < shape_fields(record)
            && (record.start[2:0] & ((3'd1 << width) - 3'd1)) == '0
            && distance + offset_t'(byte_lo) == field_offset(record, piece.fault_elem, piece.field)
            && distance + offset_t'(byte_hi) < limit_offset(record, record.evl))) begin
          fits = 1'b0;
        end
      end else if (!(VL_W'(piece.fault_elem) < record.evl
          && VL_W'(piece.fault_elem) >= VL_W'(record.vstart))) begin
        fits = 1'b0;
      end
    end
    return fits;
  endfunction

  // Contiguous walk cursor against the record start
  mau_record_t walk_record;

  assign walk_record = i_rec[i_walk_rec];

  always_comb begin
    o_walk_address = 1'b1;
    if (i_walk_busy && !walk_record.masked && walk_record.mem_mode != MEM_INDEXED
        && ((i_walk_cur_valid && VL_W'(i_walk_cur_elem) < VL_W'(walk_record.vstart))
        || (!contiguous(walk_record.mem_mode) && i_walk_gen_elem < VL_W'(walk_record.vstart)))) begin
      o_walk_address = 1'b0;
    end
    if (i_walk_busy && i_walk_cur_valid && !walk_record.masked
        && walk_record.mem_mode != MEM_INDEXED && contiguous(walk_record.mem_mode)
        && !i_walk_misaligned) begin
      if (offset_t'(i_walk_addr[15:0] - walk_record.start[15:0])
          != field_offset(walk_record, i_walk_cur_elem, i_walk_cur_field)) begin
        o_walk_address = 1'b0;
      end
    end
  end

  // Walk piece and queued pieces still to leave
  logic walk_fits;
  logic [PIECE_DEPTH-1:0] entry_fits;

  always_comb begin
    walk_fits = !(i_walk_busy && i_walk_cur_valid) || piece_fits(i_walk_piece, walk_record);
    for (int e = 0; e < PIECE_DEPTH; e++) begin
      entry_fits[e] = !i_entry_valid[e] || i_entry_done[e]
          || piece_fits(i_entry_piece[e], i_rec[i_entry_piece[e].rec]);
    end
  end

  assign o_piece_offsets = walk_fits && entry_fits == '1;

  // The held access keeps the limits even in the cycle that a stop withdraws it
  assign o_out_bounds = !i_out_valid || (i_out.store == i_store[i_out.rec]
      && i_access_hi < (ELEM_W + 1)'(i_evl[i_out.rec])
      && (!i_stop_valid[i_out.rec] || i_access_hi < (ELEM_W + 1)'(i_stop[i_out.rec]))
      && (!i_store[i_out.rec] || i_access_hi < (ELEM_W + 1)'(i_release[i_out.rec])));

endmodule
