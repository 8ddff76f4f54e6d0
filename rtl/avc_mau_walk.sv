// Memory address walk

module avc_mau_walk
  import avc_pkg::*;
  import avc_mau_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Records
    // verilator lint_off UNUSEDSIGNAL
    // The walk reads the shape and addresses of a record, not its tag or index width.
    input mau_record_t i_rec[NUM_RECORDS],
    // Only the dead, retired, walk-done and stop bits are read.
    input rec_state_t i_rec_state[NUM_RECORDS],
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_RECORDS-1:0] i_rec_kill_now,
    input logic [NUM_RECORDS-1:0] i_rec_stop_now,
    input logic i_walk_valid,
    input rec_idx_t i_walk_rec,
    // The next walk record defaults to none, which costs one cycle between walks.
    input logic i_walk_next_valid = 1'b0,
    input rec_idx_t i_walk_next_rec = '0,
    output logic o_walk_start,
    output rec_idx_t o_walk_start_rec,
    output logic o_walk_end,
    output rec_idx_t o_walk_end_rec,

    // Mask and index elements
    output rec_idx_t o_opnd_rec,
    output logic o_idx_req_valid,
    output logic [ELEM_W-1:0] o_idx_req_elem,
    input logic i_mask_valid,
    input logic [VLEN-1:0] i_mask,
    input logic i_idx_valid,
    input vaddr_t i_idx_value,

    // Pieces to translation
    output logic o_piece_valid,
    output piece_t o_piece,
    input logic i_piece_ready,
    input logic [NUM_RECORDS-1:0] i_rec_fault_known
);

  // A contiguous access holds at most eight registers of bytes, and its byte
  // vectors are kept one block longer so that any start offset fits.
  localparam int BYTES_MAX = VLEN;
  localparam int WORDS = BYTES_MAX / BLOCK_BYTES + 1;
  localparam int ALIGNED_W = WORDS * BLOCK_BYTES;
  localparam int OFFSET_W = $clog2(BYTES_MAX + 1);
  localparam int WORD_W = $clog2(WORDS);
  localparam int SPAN_W = BLOCK_W + 1;
  localparam int SEG_W = $clog2(BLOCK_BYTES * 2 + 1);
  localparam int PRODUCT_W = VL_W + FIELD_W + 4;
  localparam int ACT_W = BYTES_MAX + BLOCK_BYTES - 1;
  localparam int SEG_VEC_W = BYTES_MAX + BLOCK_BYTES;

  typedef logic [BLOCK_BYTES-1:0] block_bits_t;
  typedef logic [BLOCK_BYTES:0] block_edge_t;

  // Expand an element mask to the bytes of a contiguous access
  // Each byte offset maps to a fixed element for each shape, so the loops
  // divide only constants.
  function automatic logic [BYTES_MAX-1:0] byte_mask(
      logic [VLEN-1:0] mask, logic [FIELD_W-1:0] shape_nf_m1, eew_e shape_eew);
    logic [BYTES_MAX-1:0] slots;
    logic [BYTES_MAX-1:0] bytes;
    slots = '0;
    for (int fields = 1; fields <= 2 ** FIELD_W; fields++) begin
      if (shape_nf_m1 == FIELD_W'(fields - 1)) begin
        for (int slot = 0; slot < BYTES_MAX; slot++) slots[slot] = mask[slot/fields];
      end
    end
    bytes = '0;
    for (int width = 0; width < 4; width++) begin
      if (shape_eew == eew_e'(width)) begin
        for (int b = 0; b < BYTES_MAX; b++) bytes[b] = slots[b>>width];
      end
    end
    return bytes;
  endfunction

  // Mark the byte offsets at which a segment begins
  function automatic logic [BYTES_MAX:0] segment_starts(logic [FIELD_W-1:0] shape_nf_m1,
                                                        eew_e shape_eew);
    logic [BYTES_MAX:0] starts;
    starts = '0;
    for (int fields = 1; fields <= 2 ** FIELD_W; fields++) begin
      for (int width = 0; width < 4; width++) begin
        if (shape_nf_m1 == FIELD_W'(fields - 1) && shape_eew == eew_e'(width)) begin
          for (int b = 0; b <= BYTES_MAX; b++) starts[b] = (b % (fields << width)) == 0;
        end
      end
    end
    return starts;
  endfunction

  // Mark the segment starts from one block below a start to one block above
  function automatic logic [2*BLOCK_BYTES:0] offset_starts(logic [FIELD_W-1:0] shape_nf_m1,
                                                           eew_e shape_eew);
    logic [2*BLOCK_BYTES:0] starts;
    starts = '0;
    for (int fields = 1; fields <= 2 ** FIELD_W; fields++) begin
      for (int width = 0; width < 4; width++) begin
        if (shape_nf_m1 == FIELD_W'(fields - 1) && shape_eew == eew_e'(width)) begin
          for (int b = 0; b <= 2 * BLOCK_BYTES; b++) begin
            starts[b] = ((b - BLOCK_BYTES) % (fields << width)) == 0;
          end
        end
      end
    end
    return starts;
  endfunction

  // Count the set bits of a block edge vector
  function automatic logic [SPAN_W-1:0] count_ones(block_edge_t bits);
    logic [SPAN_W-1:0] total;
    total = '0;
    for (int k = 0; k <= BLOCK_BYTES; k++) total = total + SPAN_W'(bits[k]);
    return total;
  endfunction

  // Find the lowest set bit
  function automatic logic [BLOCK_W-1:0] lowest_set(block_bits_t bits);
    logic [BLOCK_W-1:0] index;
    index = '0;
    for (int k = BLOCK_BYTES - 1; k >= 0; k--) begin
      if (bits[k]) index = BLOCK_W'(k);
    end
    return index;
  endfunction

  logic busy_r;
  rec_idx_t rec_r;

  // Read the walking record by its own index
  // The adders and the piece read only this copy, so that no path runs from
  // the walk order into them.
  // verilator lint_off UNUSEDSIGNAL
  mau_record_t walk_record;
  // verilator lint_on UNUSEDSIGNAL
  logic walk_contiguous;
  logic walk_indexed;
  eew_e walk_eew;
  logic [SEG_W-1:0] walk_seg_bytes;
  logic [2:0] walk_low_mask;

  assign walk_record = i_rec[rec_r];

  // Size the segments of every record ahead of the walk's select
  logic [SEG_W-1:0] record_seg_bytes[NUM_RECORDS];

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      logic plain;
      logic [FIELD_W:0] fields;
      eew_e width;
      plain = (i_rec[r].mem_mode == MEM_WHOLE) || (i_rec[r].mem_mode == MEM_MASK);
      fields = plain ? (FIELD_W + 1)'(1) : (FIELD_W + 1)'(i_rec[r].nf_m1) + (FIELD_W + 1)'(1);
      width = (i_rec[r].mem_mode == MEM_MASK) ? EEW_8 : i_rec[r].eew;
      record_seg_bytes[r] = SEG_W'(fields) << width;
    end
  end

  always_comb begin
    walk_contiguous = (walk_record.mem_mode == MEM_UNIT) || (walk_record.mem_mode == MEM_FOF)
        || (walk_record.mem_mode == MEM_WHOLE) || (walk_record.mem_mode == MEM_MASK);
    walk_indexed = walk_record.mem_mode == MEM_INDEXED;
    walk_eew = (walk_record.mem_mode == MEM_MASK) ? EEW_8 : walk_record.eew;
    walk_seg_bytes = record_seg_bytes[rec_r];
    walk_low_mask = 3'((4'd1 << walk_eew) - 4'd1);
  end

  // Check the walking record's cutoffs
  logic walk_abort;

  assign walk_abort = i_rec_state[rec_r].dead || i_rec_state[rec_r].retired
      || i_rec_state[rec_r].stop_valid || i_rec_kill_now[rec_r] || i_rec_stop_now[rec_r];

  // Cursor
  logic cur_valid_r;
  vaddr_t cur_addr_r;
  logic [ELEM_W-1:0] cur_elem_r;
  logic [FIELD_W-1:0] cur_field_r;
  logic [OFFSET_W-1:0] rem_r;
  logic [WORD_W-1:0] word_r;
  logic misaligned_r;
  logic [SEG_W-1:0] seg_off_r;
  logic cur_active_r;
  logic [ACT_W-1:0] act_r;
  logic [SEG_VEC_W-1:0] seg_r;

  // Form a contiguous piece
  logic [BLOCK_W-1:0] offset;
  logic [SPAN_W-1:0] space;
  block_bits_t act_word;
  block_edge_t seg_word;
  logic c_last;
  logic [SPAN_W-1:0] c_end;
  block_bits_t c_range;
  block_bits_t c_bytes;
  logic c_any;
  logic [SPAN_W-1:0] c_count;
  logic [BLOCK_W-1:0] c_first;
  logic [ELEM_W-1:0] c_fault_elem;
  logic c_chain;

  assign offset = cur_addr_r[BLOCK_W-1:0];
  assign space  = SPAN_W'(BLOCK_BYTES) - SPAN_W'(offset);

  // Select the block's word
  // The top bit of each vector is always clear, so it is not stored.
  logic [ALIGNED_W-1:0] act_view;
  logic [  ALIGNED_W:0] seg_view;

  assign act_view = {1'b0, act_r};
  assign seg_view = {1'b0, seg_r};

  // The segment starts of the current word are held in their own register,
  // because the word select ahead of the element counts missed the cycle.
  block_edge_t seg_word_r;
  block_edge_t seg_word_next;

  always_comb begin
    act_word = '1;
    seg_word_next = '0;
    for (int w = 0; w < WORDS; w++) begin
      if (word_r == WORD_W'(w) && walk_record.masked) begin
        act_word = act_view[w*BLOCK_BYTES+:BLOCK_BYTES];
      end
      if (word_r + WORD_W'(1) == WORD_W'(w)) seg_word_next = seg_view[w*BLOCK_BYTES+:BLOCK_BYTES+1];
    end
  end

  assign seg_word = seg_word_r;

  assign c_last = rem_r <= OFFSET_W'(space);
  assign c_end  = c_last ? SPAN_W'(offset) + SPAN_W'(rem_r) : SPAN_W'(BLOCK_BYTES);

  // Count the segment starts inside the piece
  // The first active byte is searched from the offset up, because it lies
  // below the range end whenever any byte is active. Each count is one
  // popcount of masks that are ready early, so that no encoder or select
  // sits between the registers and the element adders.
  block_bits_t from_offset;
  block_edge_t after_offset;
  block_edge_t up_to_end;
  block_edge_t up_to_first;

  always_comb begin
    for (int k = 0; k < BLOCK_BYTES; k++) begin
      c_range[k] = (k >= int'(offset)) && (k < int'(c_end));
      from_offset[k] = act_word[k] && (k >= int'(offset));
    end
    for (int k = 0; k <= BLOCK_BYTES; k++) begin
      after_offset[k] = k > int'(offset);
      up_to_end[k] = k <= int'(c_end);
      up_to_first[k] = !(|(from_offset & block_bits_t'((33'd1 << k) - 33'd1)));
    end
    c_bytes = act_word & c_range;
    c_any = |c_bytes;
    c_first = lowest_set(from_offset);
    c_count = count_ones(seg_word & after_offset & up_to_end);
    c_fault_elem = cur_elem_r + ELEM_W'(count_ones(seg_word & after_offset & up_to_first));
    c_chain = !seg_word[{1'b0, offset}];
  end

  // Find the field at the next block
  logic [FIELD_W-1:0] c_next_field;

  always_comb begin
    logic found;
    logic [SPAN_W-1:0] top;
    found = 1'b0;
    top   = '0;
    for (int k = 1; k <= BLOCK_BYTES; k++) begin
      if (seg_word[k] && (k > int'(offset))) begin
        found = 1'b1;
        top   = SPAN_W'(k);
      end
    end
    if (found) c_next_field = FIELD_W'((SPAN_W'(BLOCK_BYTES) - top) >> walk_eew);
    else c_next_field = cur_field_r + FIELD_W'(space >> walk_eew);
  end

  // Form a strided or indexed piece
  // The fit adds the cursor's offset and space rather than subtract from the
  // record's segment size, to keep an adder off the end-of-walk path.
  logic e_fits;
  logic [SPAN_W-1:0] e_len;
  logic e_misaligned;
  logic e_access;
  logic e_seg_last;
  block_bits_t e_bytes;

  always_comb begin
    e_fits = (SEG_W + 1)'(seg_off_r) + (SEG_W + 1)'(space) >= (SEG_W + 1)'(walk_seg_bytes);
    e_len = e_fits ? SPAN_W'(walk_seg_bytes - seg_off_r) : space;
    e_misaligned = (seg_off_r == '0) && ((cur_addr_r[2:0] & walk_low_mask) != '0);
    e_access = cur_active_r && !e_misaligned;
    e_seg_last = !e_access || e_fits;
    for (int k = 0; k < BLOCK_BYTES; k++) begin
      e_bytes[k] = e_access && (k >= int'(offset)) && (k < int'(offset) + int'(e_len));
    end
  end

  // Assemble the piece
  piece_t piece;
  logic   piece_chain;
  logic   piece_continues;
  logic   last_elem;

  assign last_elem = VL_W'(cur_elem_r) + VL_W'(1) == walk_record.evl;

  always_comb begin
    piece = '0;
    piece.rec = rec_r;
    piece.store = walk_record.store;
    piece.block = cur_addr_r[VA_W-1:BLOCK_W];
    if (walk_contiguous) begin
      piece.misaligned = misaligned_r && c_any;
      piece.bytes = piece.misaligned ? '0 : c_bytes;
      piece.lookup = c_any && !piece.misaligned;
      piece.fault_elem = c_fault_elem;
      piece.fault_vaddr = {cur_addr_r[VA_W-1:BLOCK_W], c_first};
      piece.field = act_word[offset] ? cur_field_r : '0;
      piece.elem_lo = cur_elem_r;
      piece.chain = c_chain;
      if (piece.misaligned) begin
        piece.completes = 1'b1;
        piece.elem_hi = c_fault_elem;
        piece.last = 1'b1;
      end else begin
        piece.completes = c_count != '0;
        piece.elem_hi = cur_elem_r + ELEM_W'(c_count) - ELEM_W'(1);
        piece.last = c_last;
      end
    end else begin
      piece.misaligned = cur_active_r && e_misaligned;
      piece.bytes = e_bytes;
      piece.lookup = e_access;
      piece.fault_elem = cur_elem_r;
      piece.fault_vaddr = cur_addr_r;
      piece.field = FIELD_W'(seg_off_r >> walk_eew);
      piece.elem_lo = cur_elem_r;
      piece.elem_hi = cur_elem_r;
      piece.chain = seg_off_r != '0;
      piece.completes = e_seg_last;
      piece.last = piece.misaligned || (e_seg_last && last_elem);
    end
  end

  assign piece_chain = walk_contiguous ? c_chain : (seg_off_r != '0);
  assign piece_continues = walk_contiguous ? !c_last : !e_seg_last;

  // Turn to the next record once the walking one needs no more operands
  // From then on the mask, index and start reads serve the next record, so
  // that it can start in the cycle that the final piece leaves.
  logic prep_r;
  logic [VL_W-1:0] gen_elem_r;
  logic gen_done;
  logic fresh;
  logic cand_valid;
  rec_idx_t rec_sel;
  // verilator lint_off UNUSEDSIGNAL
  // The tag, the index width and the release and report fields belong to other units.
  mau_record_t record;
  rec_state_t state;
  // verilator lint_on UNUSEDSIGNAL

  // Count the elements left to walk
  // A zero test of this count replaces a compare with evl ahead of the
  // record select.
  logic [VL_W-1:0] gen_left_r;

  assign gen_done = busy_r && (walk_contiguous ? !prep_r : (gen_left_r == '0));
  assign fresh = !busy_r || gen_done;
  assign cand_valid = busy_r ? i_walk_next_valid : i_walk_valid;
  assign rec_sel = !busy_r ? i_walk_rec : (gen_done ? i_walk_next_rec : rec_r);
  assign record = i_rec[rec_sel];
  assign state = i_rec_state[rec_sel];

  // Stop at a known fault
  // A known fault ends the walk only where no element is left half walked,
  // so every element with a byte in a piece has all of its pieces.
  logic fault_stop;

  assign fault_stop = busy_r && i_rec_fault_known[rec_r] && (!cur_valid_r || !piece_chain);

  // Hand the piece over
  logic accept;

  assign o_piece_valid = busy_r && cur_valid_r && !walk_abort && !fault_stop;
  assign o_piece = piece;
  assign accept = o_piece_valid && i_piece_ready;

  // Decode shape
  // Whole-register and mask accesses are walked as one field, and mask
  // accesses always move bytes.
  logic contiguous;
  logic indexed;
  logic [FIELD_W-1:0] nf_m1;
  eew_e eew;
  logic [2:0] elem_low_mask;
  logic [VL_W-1:0] vstart_wide;

  always_comb begin
    contiguous = (record.mem_mode == MEM_UNIT) || (record.mem_mode == MEM_FOF)
        || (record.mem_mode == MEM_WHOLE) || (record.mem_mode == MEM_MASK);
    indexed = record.mem_mode == MEM_INDEXED;
    nf_m1 = ((record.mem_mode == MEM_WHOLE) || (record.mem_mode == MEM_MASK)) ? '0 : record.nf_m1;
    eew = (record.mem_mode == MEM_MASK) ? EEW_8 : record.eew;
    elem_low_mask = 3'((4'd1 << eew) - 4'd1);
    vstart_wide = VL_W'(record.vstart);
  end

  // Check the record's cutoffs
  logic abort;

  assign abort = state.dead || state.retired || state.stop_valid || i_rec_kill_now[rec_sel]
      || i_rec_stop_now[rec_sel];

  logic mask_ok;

  assign mask_ok = !record.masked || i_mask_valid;

  // Start a walk
  // A record whose walk ended in the previous cycle is not started again,
  // because its walk-done bit lands only in this cycle. A busy walk starts
  // the next record only when that record walks, so that one cycle never
  // ends two walks.
  logic ended_r;
  rec_idx_t ended_rec_r;
  logic start;
  logic start_end;
  logic start_walk;

  // Compare vstart with evl for every record ahead of the select
  // The select of the next record already lies behind the end-of-walk compare.
  logic start_ok;
  logic [NUM_RECORDS-1:0] has_elements;
  logic [NUM_RECORDS-1:0] has_two_elements;
  logic [VL_W-1:0] record_span[NUM_RECORDS];

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      has_elements[r] = VL_W'(i_rec[r].vstart) < i_rec[r].evl;
      has_two_elements[r] = VL_W'(i_rec[r].vstart) + VL_W'(1) < i_rec[r].evl;
      record_span[r] = i_rec[r].evl - VL_W'(i_rec[r].vstart);
    end
  end

  assign start = i_rst_n && fresh && cand_valid && !state.walk_done
      && !(ended_r && (ended_rec_r == rec_sel));
  assign start_ok = !abort && has_elements[rec_sel];
  assign start_end = start && !busy_r && !start_ok;
  assign start_walk = start && start_ok && (!busy_r || (accept && piece.last));

  // End the walk
  logic walk_end;

  logic walk_end_busy;
  logic same_walk;

  assign walk_end_busy = busy_r && (walk_abort || fault_stop || (accept && piece.last));
  assign walk_end = start_end || walk_end_busy;
  assign same_walk = busy_r && !walk_end_busy;
  assign o_walk_end = walk_end;
  assign o_walk_end_rec = busy_r ? rec_r : i_walk_rec;
  assign o_walk_start = start_walk;
  assign o_walk_start_rec = rec_sel;

  // Size a contiguous access
  // verilator lint_off UNUSEDSIGNAL
  // Only the assertions read the bits above a legal access size.
  logic [PRODUCT_W-1:0] start_product;
  logic [PRODUCT_W-1:0] total_product;
  // verilator lint_on UNUSEDSIGNAL
  logic [ OFFSET_W-1:0] prep_offset_r;
  logic [ OFFSET_W-1:0] first_offset;
  logic [ OFFSET_W-1:0] total_bytes;

  always_comb begin
    start_product = (PRODUCT_W'(vstart_wide) * PRODUCT_W'({1'b0, nf_m1} + 4'd1)) << eew;
    total_product = (PRODUCT_W'(record.evl) * PRODUCT_W'({1'b0, nf_m1} + 4'd1)) << eew;
    first_offset  = fresh ? '0 : prep_offset_r;
  end

  // Size every record ahead of the select
  // The products are taken from the record registers, so that no multiply
  // follows the select of the next record.
  logic [OFFSET_W-1:0] record_total_bytes[NUM_RECORDS];
  logic [OFFSET_W-1:0] record_start_bytes[NUM_RECORDS];

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      logic plain;
      logic [FIELD_W:0] fields;
      eew_e width;
      plain = (i_rec[r].mem_mode == MEM_WHOLE) || (i_rec[r].mem_mode == MEM_MASK);
      fields = plain ? (FIELD_W + 1)'(1) : (FIELD_W + 1)'(i_rec[r].nf_m1) + (FIELD_W + 1)'(1);
      width = (i_rec[r].mem_mode == MEM_MASK) ? EEW_8 : i_rec[r].eew;
      record_total_bytes[r] = OFFSET_W'((PRODUCT_W'(i_rec[r].evl) * PRODUCT_W'(fields)) << width);
      record_start_bytes[r] = OFFSET_W'((PRODUCT_W'(i_rec[r].vstart) * PRODUCT_W'(fields)) << width);
    end
  end

  assign total_bytes = record_total_bytes[rec_sel];

  // Load the first contiguous piece
  // A nonzero vstart spends one cycle on its byte offset first. A record in
  // that cycle is not gen_done, so the select still reads it.
  logic load_first;
  logic [BLOCK_W-1:0] base_offset;
  logic [WORD_W-1:0] first_word;
  logic [ACT_W-1:0] act_aligned;
  logic [SEG_VEC_W-1:0] seg_aligned;

  assign load_first = contiguous && mask_ok
      && (start_walk ? (record.vstart == '0) : (same_walk && prep_r));

  always_comb begin
    base_offset = record.start[BLOCK_W-1:0] - first_offset[BLOCK_W-1:0];
    first_word = WORD_W'(first_offset >> BLOCK_W)
        + WORD_W'(record.start[BLOCK_W-1:0] < first_offset[BLOCK_W-1:0]);
    act_aligned = ACT_W'(byte_mask(i_mask, nf_m1, eew)) << base_offset;
    seg_aligned = SEG_VEC_W'(segment_starts(nf_m1, eew)) << base_offset;
  end

  // Find the segment starts of the first word
  // The byte at the block offset of record.start is a segment start, so the
  // word is a start pattern around that offset, clipped to the bytes of the
  // vector. It is kept off the vector shift and its word select, which missed
  // the cycle behind the record select.
  logic [OFFSET_W:0] prep_reach;
  block_edge_t first_seg_word;

  assign prep_reach = (OFFSET_W + 1)'(walk_record.start[BLOCK_W-1:0]) + (OFFSET_W + 1)'(BYTES_MAX)
      - (OFFSET_W + 1)'(prep_offset_r);

  always_comb begin
    logic [3*BLOCK_BYTES:0] spread;
    logic [BLOCK_W-1:0] walk_offset;
    logic keep;
    spread = (3 * BLOCK_BYTES + 1)'(offset_starts(nf_m1, eew)) << record.start[BLOCK_W-1:0];
    walk_offset = walk_record.start[BLOCK_W-1:0];
    for (int k = 0; k <= BLOCK_BYTES; k++) begin
      if (fresh) begin
        keep = k >= int'(record.start[BLOCK_W-1:0]);
      end else begin
        keep = (OFFSET_W + 1)'(k) + (OFFSET_W + 1)'(prep_offset_r) >= (OFFSET_W + 1)'(walk_offset)
            && (OFFSET_W + 1)'(k) <= prep_reach;
      end
      first_seg_word[k] = spread[BLOCK_BYTES+k] && keep;
    end
  end

  // Walk strided and indexed elements
  logic gen_first_r;
  vaddr_t elem_addr_r;
  vaddr_t stride_r;
  logic idx_valid_r;
  rec_idx_t idx_rec_r;
  logic [ELEM_W-1:0] idx_elem_r;
  logic idx_active_r;
  vaddr_t idx_value_r;
  vaddr_t idx_base_r;

  logic idx_next;
  logic idx_useful;
  logic [VL_W-1:0] gen_elem;
  logic gen_left;
  logic gen_active;
  logic need_new;
  logic walk_gen;
  logic start_gen;
  logic consume;
  logic fetch_own;
  logic fetch_ok;
  logic fetch;
  logic load_new;
  logic advance;

  // Find the element of the next address
  // The walking record steps its own counter. The next record starts at
  // vstart, or one past it when its first index is already held. Its compare
  // with evl comes from the per-record compares, and the element after this
  // one is formed beside it, so that no adder follows the record select or
  // the fetch decision.
  logic [VL_W-1:0] gen_elem_after;

  always_comb begin
    idx_next   = fresh && idx_valid_r && (idx_rec_r == rec_sel);
    gen_elem   = fresh ? vstart_wide + VL_W'(idx_next) : gen_elem_r;
    gen_elem_after = fresh ? vstart_wide + VL_W'(idx_next) + VL_W'(1) : gen_elem_r + VL_W'(1);
    if (fresh) gen_left = idx_next ? has_two_elements[rec_sel] : has_elements[rec_sel];
    else gen_left = gen_elem_r < walk_record.evl;
    gen_active = !record.masked || i_mask[gen_elem[ELEM_W-1:0]];
    need_new   = !cur_valid_r || start_walk || (accept && e_seg_last);
  end

  // Load an element into the cursor
  // The walking record's last index can still wait in the register after its
  // operands are done, so its loads check the register's record, not the select.
  always_comb begin
    walk_gen = same_walk && !gen_done && !walk_contiguous && !walk_indexed && need_new && mask_ok;
    start_gen = start_walk && !contiguous && !indexed && mask_ok;
    consume = need_new && idx_valid_r && ((same_walk && walk_indexed && (idx_rec_r == rec_r))
        || (start_walk && indexed && idx_next));
    load_new = consume || walk_gen || start_gen;
    advance = accept && piece_continues;
  end

  // Fetch an index
  // While the final pieces wait, the first index of the next record is fetched
  // ahead. An index of a record that neither walks nor comes next is dropped.
  always_comb begin
    idx_useful = idx_valid_r && ((same_walk && (idx_rec_r == rec_r))
        || (fresh && cand_valid && !start_end && (idx_rec_r == rec_sel)));
    fetch_own = same_walk && !gen_done && walk_indexed;
    fetch_ok = fetch_own || start_walk || (gen_done && cand_valid && same_walk);
    fetch = fetch_ok && !contiguous && indexed && gen_left && mask_ok && i_idx_valid
        && (!idx_useful || consume);
  end

  assign o_opnd_rec = rec_sel;
  assign o_idx_req_valid = (fresh ? cand_valid : busy_r) && !contiguous && indexed && gen_left;
  assign o_idx_req_elem = gen_elem[ELEM_W-1:0];

  // Step the cursor
  vaddr_t next_block;
  vaddr_t new_addr;
  logic cursor_load;

  // Step to the next block with registered group flags
  // Synthesis turned every prefix of the block address into one serial chain
  // behind the cursor mux, so the carry above bit 31 comes from a flag per
  // group of eight bits, loaded with the cursor, that says the group is all
  // ones. The flags start above the low 16 bits that the proofs' induction
  // invariants tie to the record start, because no invariant covers them.
  localparam int LOW_BITS = 32 - BLOCK_W;
  localparam int CARRY_GROUP_W = 8;
  localparam int CARRY_GROUPS = (BLOCK_ADDR_W - LOW_BITS) / CARRY_GROUP_W;
  localparam int FLAGS = CARRY_GROUPS - 1;

  typedef logic [FLAGS-1:0] group_flags_t;

  // Flag the groups of a block address that are all ones
  function automatic group_flags_t group_ones(logic [BLOCK_ADDR_W-1:0] block);
    group_flags_t ones;
    for (int g = 0; g < FLAGS; g++) ones[g] = &block[LOW_BITS+g*CARRY_GROUP_W+:CARRY_GROUP_W];
    return ones;
  endfunction

  group_flags_t cur_group_ones_r;
  group_flags_t step_group_ones;
  logic [BLOCK_ADDR_W-1:0] carry_in;

  always_comb begin
    logic [BLOCK_ADDR_W-1:0] block;
    logic [CARRY_GROUPS-1:0] group_carry;
    logic [CARRY_GROUP_W-1:0] bits;
    block = cur_addr_r[VA_W-1:BLOCK_W];
    for (int k = 0; k < LOW_BITS; k++) begin
      carry_in[k] = &(block[LOW_BITS-1:0] | ~LOW_BITS'((33'd1 << k) - 33'd1));
    end
    for (int g = 0; g < CARRY_GROUPS; g++) begin
      group_carry[g] = &block[LOW_BITS-1:0]
          && &(cur_group_ones_r | ~group_flags_t'((33'd1 << g) - 33'd1));
      bits = block[LOW_BITS+g*CARRY_GROUP_W+:CARRY_GROUP_W];
      for (int k = 0; k < CARRY_GROUP_W; k++) begin
        carry_in[LOW_BITS+g*CARRY_GROUP_W+k] = group_carry[g]
            && &(bits | ~CARRY_GROUP_W'((33'd1 << k) - 33'd1));
      end

      // Flag a group that the carry takes from all ones but bit 0 to all ones
      if (g < FLAGS) begin
        step_group_ones[g] = group_carry[g] ? (&bits[CARRY_GROUP_W-1:1] && !bits[0])
            : cur_group_ones_r[g];
      end
    end
  end

  assign next_block = {cur_addr_r[VA_W-1:BLOCK_W] ^ carry_in, BLOCK_W'(0)};

  // Add the stride to the previous element, or the index to the base
  vaddr_t stride_addr;
  vaddr_t index_addr;

  // Add in three parts, each upper part formed for both carries
  // Synthesis builds a 64-bit add just fast enough for its own estimate,
  // which left the cursor loads with no margin in the timing report. Parts of
  // 22 bits fit with room even as ripple chains.
  localparam int PART_W = 22;
  localparam int TOP_W = VA_W - 2 * PART_W;

  function automatic vaddr_t add_parts(vaddr_t a, vaddr_t b);
    logic [PART_W:0] low;
    logic [PART_W:0] middle;
    logic [PART_W:0] middle_carry;
    logic [TOP_W-1:0] top;
    logic [TOP_W-1:0] top_carry;
    logic [PART_W:0] middle_sum;

    // Add each part
    // The carry-in sums are written as a - ~b, so that synthesis does not build
    // them as an increment behind a + b.
    low = (PART_W + 1)'(a[PART_W-1:0]) + (PART_W + 1)'(b[PART_W-1:0]);
    middle = (PART_W + 1)'(a[2*PART_W-1:PART_W]) + (PART_W + 1)'(b[2*PART_W-1:PART_W]);
    middle_carry = {1'b0, a[2*PART_W-1:PART_W]} - {1'b1, ~b[2*PART_W-1:PART_W]};
    top = a[VA_W-1:2*PART_W] + b[VA_W-1:2*PART_W];
    top_carry = a[VA_W-1:2*PART_W] - ~b[VA_W-1:2*PART_W];

    // Select by the carries
    middle_sum = low[PART_W] ? middle_carry : middle;
    return {middle_sum[PART_W] ? top_carry : top, middle_sum[PART_W-1:0], low[PART_W-1:0]};
  endfunction

  assign stride_addr = add_parts(elem_addr_r, stride_r);
  assign index_addr = add_parts(idx_base_r, idx_value_r);
  assign new_addr = consume ? index_addr : ((start_walk || gen_first_r) ? record.start : stride_addr);

  // Flag the groups of each loaded address ahead of the late selects
  group_flags_t start_group_ones;
  group_flags_t new_group_ones;

  assign start_group_ones = group_ones(record.start[VA_W-1:BLOCK_W]);
  assign new_group_ones = consume ? group_ones(index_addr[VA_W-1:BLOCK_W])
      : ((start_walk || gen_first_r) ? start_group_ones : group_ones(stride_addr[VA_W-1:BLOCK_W]));
  assign cursor_load = load_first || load_new || advance;

  logic cursor_gclk;

  avc_clock_gate #(
      .FLOPS(VA_W + FLAGS + ELEM_W + FIELD_W + OFFSET_W + WORD_W + BLOCK_BYTES + 1 + 2 + SEG_W)
  ) u_cursor_gate (
      .i_clk    (i_clk),
      .i_enable (cursor_load),
      .i_test_en(i_test_en),
      .o_gclk   (cursor_gclk)
  );

  always_ff @(posedge cursor_gclk) begin
    if (load_first) begin
      cur_addr_r <= record.start;
      cur_group_ones_r <= start_group_ones;
      cur_elem_r <= record.vstart;
      cur_field_r <= '0;
      rem_r <= total_bytes - first_offset;
      word_r <= first_word;
      misaligned_r <= (record.start[2:0] & elem_low_mask) != '0;
    end else if (load_new) begin
      cur_addr_r <= new_addr;
      cur_group_ones_r <= new_group_ones;
      cur_elem_r <= consume ? idx_elem_r : gen_elem[ELEM_W-1:0];
      seg_off_r <= '0;
      cur_active_r <= consume ? idx_active_r : gen_active;
    end else if (walk_contiguous) begin
      cur_addr_r <= next_block;
      cur_group_ones_r <= step_group_ones;
      cur_elem_r <= cur_elem_r + ELEM_W'(c_count);
      cur_field_r <= c_next_field;
      rem_r <= rem_r - OFFSET_W'(space);
      word_r <= word_r + WORD_W'(1);
    end else begin
      cur_addr_r <= next_block;
      cur_group_ones_r <= step_group_ones;
      seg_off_r <= seg_off_r + SEG_W'(e_len);
    end
  end

  // Load the segment starts of the cursor's word
  // A contiguous walk that holds a piece short of its last moves on in this
  // word, and every other load of a contiguous cursor is its first. Selecting
  // on that keeps the start decision off these 33 data selects. The select
  // reads the contiguous piece's own end, not piece.last, which also waits
  // for the strided piece.
  logic seg_word_step;

  assign seg_word_step = busy_r && cur_valid_r && walk_contiguous && !c_last
      && !(misaligned_r && c_any);

  always_ff @(posedge cursor_gclk) begin
    seg_word_r <= seg_word_step ? seg_word_next : first_seg_word;
  end

  // Hold the byte vectors of a contiguous access
  logic act_gclk;
  logic seg_gclk;

  avc_clock_gate #(
      .FLOPS(ACT_W)
  ) u_act_gate (
      .i_clk    (i_clk),
      .i_enable (load_first && record.masked),
      .i_test_en(i_test_en),
      .o_gclk   (act_gclk)
  );

  always_ff @(posedge act_gclk) begin
    act_r <= act_aligned;
  end

  avc_clock_gate #(
      .FLOPS(SEG_VEC_W)
  ) u_seg_gate (
      .i_clk    (i_clk),
      .i_enable (load_first),
      .i_test_en(i_test_en),
      .o_gclk   (seg_gclk)
  );

  always_ff @(posedge seg_gclk) begin
    seg_r <= seg_aligned;
  end

  // Hold the byte offset of vstart
  logic prep_gclk;

  avc_clock_gate #(
      .FLOPS(OFFSET_W)
  ) u_prep_gate (
      .i_clk    (i_clk),
      .i_enable (start_walk && contiguous),
      .i_test_en(i_test_en),
      .o_gclk   (prep_gclk)
  );

  always_ff @(posedge prep_gclk) begin
    prep_offset_r <= record_start_bytes[rec_sel];
  end

  // Hold the strided element address
  logic elem_gclk;

  avc_clock_gate #(
      .FLOPS(VA_W)
  ) u_elem_gate (
      .i_clk    (i_clk),
      .i_enable (load_new && !consume),
      .i_test_en(i_test_en),
      .o_gclk   (elem_gclk)
  );

  always_ff @(posedge elem_gclk) begin
    elem_addr_r <= new_addr;
  end

  // Hold the walking record's stride
  logic stride_gclk;

  avc_clock_gate #(
      .FLOPS(VA_W)
  ) u_stride_gate (
      .i_clk    (i_clk),
      .i_enable (start_walk),
      .i_test_en(i_test_en),
      .o_gclk   (stride_gclk)
  );

  always_ff @(posedge stride_gclk) begin
    stride_r <= record.stride;
  end

  // Hold the fetched index
  logic idx_gclk;

  avc_clock_gate #(
      .FLOPS(2 * VA_W + REC_W + ELEM_W + 1)
  ) u_idx_gate (
      .i_clk    (i_clk),
      .i_enable (fetch),
      .i_test_en(i_test_en),
      .o_gclk   (idx_gclk)
  );

  always_ff @(posedge idx_gclk) begin
    idx_value_r  <= i_idx_value;
    idx_base_r   <= record.start;
    idx_rec_r    <= rec_sel;
    idx_elem_r   <= gen_elem[ELEM_W-1:0];
    idx_active_r <= gen_active;
  end

  // Count the elements left at a start
  // Both counts are formed ahead of the late step decision, which only picks one.
  logic [VL_W-1:0] start_left;

  assign start_left = record_span[rec_sel] - VL_W'(idx_next);

  // Update control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      rec_r <= '0;
      prep_r <= 1'b0;
      cur_valid_r <= 1'b0;
      gen_elem_r <= '0;
      gen_left_r <= '0;
      gen_first_r <= 1'b0;
      idx_valid_r <= 1'b0;
      ended_r <= 1'b0;
      ended_rec_r <= '0;
    end else begin
      ended_r <= walk_end;
      ended_rec_r <= o_walk_end_rec;
      if (start_walk) begin
        busy_r <= 1'b1;
        rec_r  <= rec_sel;
      end else if (walk_end) begin
        busy_r <= 1'b0;
      end
      prep_r <= (start_walk && contiguous && !load_first) || (prep_r && same_walk && !load_first);
      cur_valid_r <= load_first || load_new
          || (same_walk && cur_valid_r && (!accept || piece_continues));
      if (start_walk || walk_gen || fetch_own) begin
        gen_elem_r <= (walk_gen || start_gen || (fetch && (start_walk || fetch_own))) ? gen_elem_after
            : gen_elem;
      end
      if (start_walk) begin
        gen_left_r <= (start_gen || fetch) ? start_left - VL_W'(1) : start_left;
      end else if (walk_gen || fetch_own) begin
        gen_left_r <= (walk_gen || fetch) ? gen_left_r - VL_W'(1) : gen_left_r;
      end
      idx_valid_r <= fetch || (idx_useful && !consume);
      gen_first_r <= (start_walk && !contiguous && !indexed && !start_gen)
          || (gen_first_r && same_walk && !walk_gen);
    end
  end

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  localparam int UNGATED_FLOPS = 1 + REC_W + 1 + 1 + 2 * VL_W + 1 + 1 + 1 + REC_W;

  int unsigned total_flops;
  int unsigned enabled_flops;

  assign total_flops = UNGATED_FLOPS + u_cursor_gate.total_flops + u_act_gate.total_flops
      + u_seg_gate.total_flops + u_prep_gate.total_flops + u_elem_gate.total_flops
      + u_stride_gate.total_flops
      + u_idx_gate.total_flops;
  assign enabled_flops = UNGATED_FLOPS + u_cursor_gate.enabled_flops + u_act_gate.enabled_flops
      + u_seg_gate.enabled_flops + u_prep_gate.enabled_flops + u_elem_gate.enabled_flops
      + u_stride_gate.enabled_flops
      + u_idx_gate.enabled_flops;
`endif

  // Assertions
`ifndef SYNTHESIS
  // Track the next element a piece must complete
  logic [VL_W-1:0] expect_elem_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) expect_elem_r <= '0;
    else if (start_walk) expect_elem_r <= vstart_wide;
    else if (accept && piece.completes) expect_elem_r <= VL_W'(piece.elem_hi) + VL_W'(1);
  end

  a_walk_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> i_walk_valid && (i_walk_rec == rec_r));

  a_contiguous_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_walk && contiguous |-> 32'(total_product) <= BYTES_MAX
      && 32'(start_product) < BYTES_MAX);

  a_completes_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && piece.completes |-> VL_W'(piece.elem_lo) == expect_elem_r
      && piece.elem_hi >= piece.elem_lo && VL_W'(piece.elem_hi) < walk_record.evl);

  a_fault_elem_in_piece :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_piece_valid && (piece.lookup || piece.misaligned) |-> piece.fault_elem >= piece.elem_lo
      && VL_W'(piece.fault_elem) < walk_record.evl);

  a_lookup_has_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_piece_valid |-> piece.lookup == (piece.bytes != '0) && !(piece.lookup && piece.misaligned));

  a_no_piece_after_cutoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_piece_valid |-> !i_rec_state[rec_r].dead && !i_rec_state[rec_r].stop_valid
      && !i_rec_kill_now[rec_r] && !i_rec_stop_now[rec_r]);

  a_piece_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_piece_valid && !walk_contiguous |-> int'(offset) + int'(e_len) <= BLOCK_BYTES);

  a_group_ones_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> cur_group_ones_r == group_ones(cur_addr_r[VA_W-1:BLOCK_W]));

  a_word_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && cur_valid_r && walk_contiguous |-> 32'(word_r) < WORDS);

  a_index_behind_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      idx_valid_r && busy_r && (idx_rec_r == rec_r) |-> VL_W'(idx_elem_r) < gen_elem_r);

  a_elements_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && !walk_contiguous |-> gen_left_r == walk_record.evl - gen_elem_r);

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {load_first, consume, walk_gen, start_gen}
  ));

  a_start_after_final_piece :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_walk && busy_r |-> gen_done && accept && piece.last && (rec_sel != rec_r));

`endif

endmodule
