// Memory address unit piece queue and access issue

module avc_mau_access
  import avc_pkg::*;
  import avc_mau_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Pieces from translation
    input  logic        i_queue_push,
    input  piece_t      i_queue_piece,
    input  lookup_id_t  i_queue_slot,
    output logic        o_queue_ready,
    input  slot_state_t i_slot       [NUM_LOOKUPS],

    // Records
    input mau_record_t                   i_rec           [NUM_RECORDS],
    input rec_state_t                    i_rec_state     [NUM_RECORDS],
    input logic        [NUM_RECORDS-1:0] i_rec_kill_now,
    input logic        [NUM_RECORDS-1:0] i_rec_stop_now,
    input logic        [NUM_RECORDS-1:0] i_xlate_rec_busy,
    input logic                          i_alloc = 1'b0,
    input rec_idx_t                      i_alloc_rec = '0,

    // Queue view for the report unit
    input  logic       [PIECE_DEPTH-1:0] i_report_owed,
    output logic       [PIECE_DEPTH-1:0] o_entry_valid,
    output piece_t                       o_entry_piece[PIECE_DEPTH],
    output lookup_id_t                   o_entry_slot [PIECE_DEPTH],
    output piece_idx_t                   o_head,
    output logic                         o_push,
    output piece_idx_t                   o_push_index,

    // Pops back to translation
    output logic       o_piece_pop,
    output lookup_id_t o_pop_slot,
    output logic       o_pop_lookup,

    output logic [NUM_RECORDS-1:0] o_access_rec_busy,

    // Memory port
    output logic        o_mem_valid,
    output mem_access_t o_mem,
    input  logic        i_mem_ready,

    output logic o_err_handshake
);

  // Byte offsets within one record span at most 256 segments of 64 bytes plus one block.
  localparam int OFFSET_W = 16;
  localparam int PAGE_BLOCK_W = PAGE_W - BLOCK_W;

  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic [PIECE_W:0] count_t;

  // Tell the contiguous modes apart
  // Their bytes lie at increasing offsets from the record start, so a stop or release limit
  // becomes one byte offset. Strided and indexed pieces hold one element or segment.
  function automatic logic contiguous(mem_mode_e mode);
    return (mode == MEM_UNIT) || (mode == MEM_FOF) || (mode == MEM_WHOLE) || (mode == MEM_MASK);
  endfunction

  // Convert an element limit to a byte offset from the record start
  function automatic offset_t limit_offset(mem_mode_e mode, logic [FIELD_W-1:0] nf_m1, eew_e eew,
                                           logic [VSTART_W-1:0] vstart, logic [VL_W-1:0] limit);
    logic [VL_W-1:0] count;
    logic [FIELD_W:0] fields;
    logic [OFFSET_W-1:0] product;
    count = (limit > VL_W'(vstart)) ? limit - VL_W'(vstart) : '0;
    fields = ((mode == MEM_WHOLE) || (mode == MEM_MASK)) ? (FIELD_W + 1)'(1)
        : (FIELD_W + 1)'(nf_m1) + (FIELD_W + 1)'(1);
    product = OFFSET_W'(count) * OFFSET_W'(fields);
    return offset_t'(product << eew);
  endfunction

  // Build a mask of the bytes below a signed offset
  function automatic logic [BLOCK_BYTES-1:0] bytes_below(offset_t limit);
    for (int b = 0; b < BLOCK_BYTES; b++) begin
      bytes_below[b] = limit > offset_t'(b);
    end
  endfunction

  // Pointers and entry state
  piece_idx_t head_r;
  piece_idx_t tail_r;
  piece_idx_t issue_r;
  count_t count_r;
  logic [PIECE_DEPTH-1:0] valid_r;
  logic [PIECE_DEPTH-1:0] done_r;

  logic push;
  logic pop;

  assign o_queue_ready = i_rst_n && (count_r != count_t'(PIECE_DEPTH));
  assign push = i_queue_push && o_queue_ready;

  // Store pieces at push
  piece_t piece_r[PIECE_DEPTH];
  lookup_id_t slot_r[PIECE_DEPTH];

  // Keep the fault address below the block only
  // Its upper bits always equal the block address, so they are rebuilt from it.
  localparam int ENTRY_FLOPS = $bits(piece_t) - (VA_W - BLOCK_W) + LOOKUP_W;

  for (genvar entry = 0; entry < PIECE_DEPTH; entry++) begin : g_entry
    logic entry_clk;
    piece_t stored_piece_r;
    lookup_id_t stored_slot_r;

    avc_clock_gate #(
        .FLOPS(ENTRY_FLOPS)
    ) u_gate (
        .i_clk    (i_clk),
        .i_enable (push && (tail_r == piece_idx_t'(entry))),
        .i_test_en(i_test_en),
        .o_gclk   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      stored_piece_r <= i_queue_piece;
      stored_slot_r  <= i_queue_slot;
    end

    always_comb begin
      piece_r[entry] = stored_piece_r;
      piece_r[entry].fault_vaddr[VA_W-1:BLOCK_W] = stored_piece_r.block;
    end

    assign slot_r[entry]  = stored_slot_r;
  end

  // Derive the per-record byte limits
  // Each is kept as the low address bits of the first byte at the limit, so a piece needs one
  // subtract from its block address. The offset and the address take a stage each, so both lag
  // the record state by two cycles. The release limit only grows, so the late copy only delays a
  // store. A piece waits while the stop copy lags, which covers a later, lower stop, and a store
  // waits while the release copy may still belong to the record's previous instruction.
  logic records_clk;
  offset_t stop_offset_r[NUM_RECORDS];
  offset_t release_offset_r[NUM_RECORDS];
  offset_t stop_end_r[NUM_RECORDS];
  offset_t release_end_r[NUM_RECORDS];
  logic [NUM_RECORDS-1:0] stop_seen_r;
  logic [NUM_RECORDS-1:0] stop_known_r;
  logic [NUM_RECORDS-1:0] release_seen_r;
  logic [NUM_RECORDS-1:0] release_known_r;
  logic [NUM_RECORDS-1:0] record_valid;
  logic [NUM_RECORDS-1:0] stop_steady;

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      record_valid[r] = i_rec_state[r].valid;
      stop_steady[r]  = i_rec_state[r].valid && i_rec_state[r].stop_valid && !i_rec_stop_now[r];
    end
  end

  // The two offsets stay below 2^15 (256 segments of 64 bytes), so their top bits hold no flop.
  avc_clock_gate #(
      .FLOPS(NUM_RECORDS * (4 * OFFSET_W - 2))
  ) u_records_gate (
      .i_clk    (i_clk),
      .i_enable (|record_valid),
      .i_test_en(i_test_en),
      .o_gclk   (records_clk)
  );

  always_ff @(posedge records_clk) begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      stop_offset_r[r] <= limit_offset(
          i_rec[r].mem_mode, i_rec[r].nf_m1, i_rec[r].eew, i_rec[r].vstart, i_rec_state[r].stop
      );
      release_offset_r[r] <= limit_offset(
          i_rec[r].mem_mode,
          i_rec[r].nf_m1,
          i_rec[r].eew,
          i_rec[r].vstart,
          i_rec_state[r].release_limit
      );
      stop_end_r[r] <= offset_t'(i_rec[r].start[OFFSET_W-1:0]) + stop_offset_r[r];
      release_end_r[r] <= offset_t'(i_rec[r].start[OFFSET_W-1:0]) + release_offset_r[r];
    end
  end

  // Restart both lags when a record takes a new instruction
  // A record can be freed and taken again in one cycle, so its valid bit need not fall between
  // two instructions.
  logic [NUM_RECORDS-1:0] alloc_onehot;

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      alloc_onehot[r] = i_alloc && (i_alloc_rec == rec_idx_t'(r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_seen_r <= '0;
      stop_known_r <= '0;
      release_seen_r <= '0;
      release_known_r <= '0;
    end else begin
      stop_seen_r <= stop_steady & ~alloc_onehot;
      stop_known_r <= stop_seen_r & stop_steady;
      release_seen_r <= record_valid & ~alloc_onehot;
      release_known_r <= release_seen_r & record_valid;
    end
  end

  // Read the next piece in program order
  // Only some fields of the selected piece, record and slot are read here.
  // verilator lint_off UNUSEDSIGNAL
  piece_t piece;
  mau_record_t record;
  rec_state_t state;
  slot_state_t slot;
  // verilator lint_on UNUSEDSIGNAL
  rec_idx_t rec;
  logic pending;
  logic known;
  logic faulting;
  logic empty;
  logic killed;
  logic [NUM_RECORDS-1:0] cut_r;

  assign piece = piece_r[issue_r];
  assign rec = piece.rec;
  assign record = i_rec[rec];
  assign state = i_rec_state[rec];
  assign slot = i_slot[slot_r[issue_r]];
  assign pending = valid_r[issue_r] && !done_r[issue_r];
  assign known = !piece.lookup || slot.done;
  assign faulting = piece.misaligned || (piece.lookup && slot.fault);
  assign empty = !piece.lookup && !piece.misaligned;
  assign killed = state.dead || i_rec_kill_now[rec];

  // Trim at the stop and check the release limit
  // A record spans less than half the offset range, so the wrapped difference is exact.
  offset_t block_low;
  offset_t stop_room;
  offset_t release_room;
  logic stop_wait;
  logic stopped;
  logic above_stop;
  logic [BLOCK_BYTES-1:0] bytes;
  logic released;

  assign block_low = offset_t'({piece.block[OFFSET_W-BLOCK_W-1:0], BLOCK_W'(0)});
  assign stop_room = stop_end_r[rec] - block_low;
  assign release_room = release_end_r[rec] - block_low;
  assign stop_wait = i_rec_stop_now[rec] || (state.stop_valid && !stop_known_r[rec]);
  assign stopped = state.stop_valid;
  assign above_stop = VL_W'(piece.fault_elem) >= state.stop;

  always_comb begin
    bytes = piece.bytes;
    if (stopped && contiguous(record.mem_mode)) bytes = bytes & bytes_below(stop_room);
    if (contiguous(record.mem_mode)) begin
      released = release_known_r[rec] && ((bytes & ~bytes_below(release_room)) == '0);
    end else begin
      released = VL_W'(piece.fault_elem) < state.release_limit;
    end
  end

  // Decide the piece
  // A kill drops a piece whether or not it is known. A faulting piece is dropped with every
  // later piece of its record, so nothing issues at or above the record's lowest fault.
  logic out_valid_r;
  mem_access_t out_r;
  piece_idx_t out_index_r;
  logic transfer;
  logic withdraw;
  logic advance;
  logic drop;
  logic issue;

  assign transfer = o_mem_valid && i_mem_ready;
  assign withdraw = out_valid_r && (i_rec_kill_now[out_r.rec] || i_rec_stop_now[out_r.rec]);
  assign advance = pending && (!out_valid_r || transfer);
  assign drop = advance && (killed || cut_r[rec] || (known && (faulting || empty))
      || (known && !stop_wait && stopped && (above_stop || bytes == '0)));
  assign issue = advance && !drop && known && !stop_wait && (!piece.store || released);

  // Form the access
  mem_access_t access;

  always_comb begin
    access = '0;
    access.store = piece.store;
    access.paddr = {slot.ppn, piece.block[PAGE_BLOCK_W-1:0], BLOCK_W'(0)};
    access.bytes = bytes;
    access.tag = record.tag;
    access.rec = rec;
    access.elem = piece.fault_elem;
    access.field = piece.field;
    access.last = piece.last;
  end

  // Hold the access until it transfers
  // A kill or stop of its record withdraws it, and the piece is decided again under the stop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (withdraw) begin
      out_valid_r <= 1'b0;
    end else if (issue) begin
      out_valid_r <= 1'b1;
    end else if (transfer) begin
      out_valid_r <= 1'b0;
    end
  end

  logic out_clk;

  // The address bits below the block are zero and hold no flop.
  avc_clock_gate #(
      .FLOPS($bits(mem_access_t) - BLOCK_W + PIECE_W)
  ) u_out_gate (
      .i_clk    (i_clk),
      .i_enable (issue),
      .i_test_en(i_test_en),
      .o_gclk   (out_clk)
  );

  always_ff @(posedge out_clk) begin
    out_r <= access;
    out_index_r <= issue_r;
  end

  assign o_mem_valid = out_valid_r && !i_rec_kill_now[out_r.rec] && !i_rec_stop_now[out_r.rec];
  assign o_mem = out_r;

  // Cut a record at its first fault
  // The bit clears once no piece of the record can arrive any more.
  logic [NUM_RECORDS-1:0] rec_in_queue;

  always_comb begin
    rec_in_queue = '0;
    for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
      if (valid_r[entry]) rec_in_queue[piece_r[entry].rec] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_r <= '0;
    end else begin
      for (int r = 0; r < NUM_RECORDS; r++) begin
        if (drop && known && faulting && (rec == rec_idx_t'(r))) begin
          cut_r[r] <= 1'b1;
        end else if (!i_rec_state[r].valid
            || (i_rec_state[r].walk_done && !i_xlate_rec_busy[r] && !rec_in_queue[r])) begin
          cut_r[r] <= 1'b0;
        end
      end
    end
  end

  // Pop the head once it has left and reported
  assign pop = valid_r[head_r] && done_r[head_r] && !i_report_owed[head_r];

  // Move the pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      issue_r <= '0;
      count_r <= '0;
      valid_r <= '0;
      done_r  <= '0;
    end else begin
      if (push) begin
        tail_r <= tail_r + piece_idx_t'(1);
        valid_r[tail_r] <= 1'b1;
        done_r[tail_r] <= 1'b0;
      end
      if (pop) begin
        head_r <= head_r + piece_idx_t'(1);
        valid_r[head_r] <= 1'b0;
      end
      count_r <= count_r + count_t'(push) - count_t'(pop);
      if (withdraw) begin
        issue_r <= out_index_r;
      end else if (drop || issue) begin
        issue_r <= issue_r + piece_idx_t'(1);
      end
      if (drop) done_r[issue_r] <= 1'b1;
      if (transfer) done_r[out_index_r] <= 1'b1;
    end
  end

  // Export the queue
  assign o_entry_valid = valid_r;
  assign o_entry_piece = piece_r;
  assign o_entry_slot = slot_r;
  assign o_head = head_r;
  assign o_push = push;
  assign o_push_index = tail_r;

  assign o_piece_pop = pop;
  assign o_pop_slot = slot_r[head_r];
  assign o_pop_lookup = piece_r[head_r].lookup;
  assign o_access_rec_busy = rec_in_queue;

  // Flag a ready without an access
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_handshake <= 1'b0;
    end else begin
      o_err_handshake <= i_mem_ready && !o_mem_valid;
    end
  end

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Pointers, count, entry bits, access valid, limit pipeline bits, cut bits and the error pulse
  localparam int UNGATED_FLOPS = 3 * PIECE_W + PIECE_W + 1 + 2 * PIECE_DEPTH + 1 + 4 * NUM_RECORDS
      + NUM_RECORDS + 1;

  int unsigned total_flops;
  int unsigned enabled_flops;
  int unsigned entry_total[PIECE_DEPTH];
  int unsigned entry_enabled[PIECE_DEPTH];

  for (genvar entry = 0; entry < PIECE_DEPTH; entry++) begin : g_entry_flops
    assign entry_total[entry]   = g_entry[entry].u_gate.total_flops;
    assign entry_enabled[entry] = g_entry[entry].u_gate.enabled_flops;
  end

  always_comb begin
    total_flops   = UNGATED_FLOPS + u_records_gate.total_flops + u_out_gate.total_flops;
    enabled_flops = UNGATED_FLOPS + u_records_gate.enabled_flops + u_out_gate.enabled_flops;
    for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
      total_flops += entry_total[entry];
      enabled_flops += entry_enabled[entry];
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
  // Keep the byte offset of the access for the checks below
  offset_t out_offset_r;

  always_ff @(posedge out_clk) begin
    out_offset_r <= block_low - offset_t'(record.start[OFFSET_W-1:0]);
  end

  // Find the highest element with a byte in the access by division
  logic [VL_W-1:0] out_top_elem;
  logic [VL_W-1:0] out_low_elem;
  // verilator lint_off UNUSEDSIGNAL
  mau_record_t out_record;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    int last_byte;
    int first_byte;
    int offset;
    int step;
    out_record = i_rec[out_r.rec];
    last_byte  = 0;
    first_byte = BLOCK_BYTES;
    for (int b = 0; b < BLOCK_BYTES; b++) begin
      if (out_r.bytes[b]) last_byte = b;
      if (out_r.bytes[BLOCK_BYTES-1-b]) first_byte = BLOCK_BYTES - 1 - b;
    end
    step = ((out_record.mem_mode == MEM_WHOLE) || (out_record.mem_mode == MEM_MASK)) ? 1
        : int'(out_record.nf_m1) + 1;
    step = step << int'(out_record.eew);
    offset = int'(out_offset_r);
    if (contiguous(out_record.mem_mode)) begin
      out_top_elem = VL_W'(int'(out_record.vstart) + (offset + last_byte) / step);
      out_low_elem = VL_W'(int'(out_record.vstart) + (offset + first_byte) / step);
    end else begin
      out_top_elem = VL_W'(out_r.elem);
      out_low_elem = VL_W'(out_r.elem);
    end
  end

  a_push_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_push |-> o_queue_ready);

  a_count_matches_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) == $countones(valid_r));

  a_push_into_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !valid_r[tail_r]);

  a_pop_after_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> valid_r[head_r]);

  a_issue_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue || drop |-> valid_r[issue_r]);

  a_in_order_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_r != head_r |-> done_r[head_r] || (out_valid_r && out_index_r == head_r));

  a_next_access_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r |-> issue_r == out_index_r + piece_idx_t'(1));

  a_mem_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_valid && !i_mem_ready |=> !out_valid_r || (o_mem == $past(
      o_mem
  )));

  a_mem_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_ready |-> o_mem_valid);

  a_no_access_for_dead_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_valid |-> !i_rec_state[o_mem.rec].dead && i_rec_state[o_mem.rec].valid);

  a_access_has_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_valid |-> o_mem.bytes != '0);

  a_store_below_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_valid && o_mem.store |-> out_top_elem < i_rec_state[o_mem.rec].release_limit);

  a_access_below_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_valid && i_rec_state[o_mem.rec].stop_valid |->
      out_top_elem < i_rec_state[o_mem.rec].stop);

  a_access_names_first_element :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_valid |-> out_low_elem == VL_W'(o_mem.elem) && out_low_elem <= out_top_elem);

  a_kill_spares_released_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r && out_r.store |-> !i_rec_kill_now[out_r.rec]);

  a_faulting_piece_not_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !faulting);

`endif

endmodule
