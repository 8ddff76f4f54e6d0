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

    // Piece queue and access register
    input logic        [PIECE_DEPTH-1:0] i_entry_valid,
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

    output logic o_shadow_fields,
    output logic o_start_pending,
    output logic o_limit_pipeline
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

endmodule
