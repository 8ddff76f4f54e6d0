// Page lookup slots

module avc_mau_xlate
  import avc_mau_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Walk
    input logic i_walk_start,
    input rec_idx_t i_walk_start_rec,
    input logic i_piece_valid,
    input piece_t i_piece,
    output logic o_piece_ready,
    output logic [NUM_RECORDS-1:0] o_rec_fault_known,
    output logic [NUM_RECORDS-1:0] o_rec_busy,

    // Piece queue
    output logic o_queue_push,
    output piece_t o_queue_piece,
    output lookup_id_t o_queue_slot,
    input logic i_queue_ready,
    output slot_state_t o_slot[NUM_LOOKUPS],
    input logic i_piece_pop,
    input lookup_id_t i_pop_slot,
    input logic i_pop_lookup,

    // Page lookups
    output logic o_tlb_req_valid,
    output tlb_req_t o_tlb_req,
    input logic i_tlb_req_ready,
    input logic i_tlb_rsp_valid,
    input tlb_rsp_t i_tlb_rsp,

    // Protocol errors
    output logic o_err_tlb_id
);

  localparam int COUNT_W = $clog2(PIECE_DEPTH + 1);

  typedef logic [NUM_LOOKUPS-1:0] slot_bits_t;

  // Find the lowest set bit of a slot vector
  function automatic lookup_id_t lowest_slot(slot_bits_t bits);
    lookup_id_t index;
    index = '0;
    for (int s = NUM_LOOKUPS - 1; s >= 0; s--) begin
      if (bits[s]) index = lookup_id_t'(s);
    end
    return index;
  endfunction

  // Slot state
  slot_bits_t valid_r;
  slot_bits_t done_r;
  slot_bits_t unsent_r;
  slot_bits_t owed_r;
  rec_idx_t owner_r[NUM_LOOKUPS];
  logic [COUNT_W-1:0] count_r[NUM_LOOKUPS];
  logic [VPN_W-1:0] slot_vpn[NUM_LOOKUPS];
  logic slot_store[NUM_LOOKUPS];

  // Compare the page with the record's slots
  logic [VPN_W-1:0] vpn;
  slot_bits_t hit_bits;
  logic hit;
  lookup_id_t hit_id;
  logic free_any;
  lookup_id_t free_id;

  assign vpn = i_piece.block[BLOCK_ADDR_W-1-:VPN_W];

  always_comb begin
    for (int s = 0; s < NUM_LOOKUPS; s++) begin
      hit_bits[s] = valid_r[s] && (owner_r[s] == i_piece.rec) && (slot_vpn[s] == vpn);
    end
    hit = |hit_bits;
    hit_id = lowest_slot(hit_bits);
    free_any = !(&valid_r);
    free_id = lowest_slot(~valid_r);
  end

  // Accept the piece
  // A piece on a new page waits for a free slot.
  logic need_alloc;
  logic push;
  logic use_slot;
  logic alloc;
  lookup_id_t slot_id;

  assign need_alloc = i_piece.lookup && !hit;
  assign o_piece_ready = i_rst_n && i_queue_ready && (!need_alloc || free_any);
  assign push = i_piece_valid && o_piece_ready;
  assign use_slot = push && i_piece.lookup;
  assign alloc = push && need_alloc;
  assign slot_id = hit ? hit_id : free_id;

  assign o_queue_push = push;
  assign o_queue_piece = i_piece;
  assign o_queue_slot = slot_id;

  // Pick the next request
  // A slot whose request could not enter the register waits as unsent and
  // goes ahead of newer allocations.
  logic req_valid_r;
  tlb_req_t req_r;
  logic req_take;
  logic req_open;
  logic load_unsent;
  logic load_alloc;
  lookup_id_t unsent_id;
  tlb_req_t req_next;

  assign req_take = req_valid_r && i_tlb_req_ready;
  assign req_open = !req_valid_r || req_take;
  assign unsent_id = lowest_slot(unsent_r);
  assign load_unsent = req_open && (unsent_r != '0);
  assign load_alloc = req_open && (unsent_r == '0) && alloc;

  always_comb begin
    if (load_unsent) begin
      req_next.id = unsent_id;
      req_next.vpn = slot_vpn[unsent_id];
      req_next.store = slot_store[unsent_id];
    end else begin
      req_next.id = free_id;
      req_next.vpn = vpn;
      req_next.store = i_piece.store;
    end
  end

  logic req_gclk;

  avc_clock_gate #(
      .FLOPS($bits(tlb_req_t))
  ) u_req_gate (
      .i_clk    (i_clk),
      .i_enable (load_unsent || load_alloc),
      .i_test_en(i_test_en),
      .o_gclk   (req_gclk)
  );

  always_ff @(posedge req_gclk) begin
    req_r <= req_next;
  end

  assign o_tlb_req_valid = req_valid_r;
  assign o_tlb_req = req_r;

  // Check the response
  logic rsp_ok;
  logic rsp_bad;

  assign rsp_ok  = i_tlb_rsp_valid && owed_r[i_tlb_rsp.id];
  assign rsp_bad = i_tlb_rsp_valid && !owed_r[i_tlb_rsp.id];

  // Update each slot
  slot_bits_t alloc_bits;
  slot_bits_t answer_bits;

  for (genvar s = 0; s < NUM_LOOKUPS; s++) begin : gen_slot
    logic joined;
    logic popped;
    logic [COUNT_W-1:0] count_next;
    logic done_next;

    assign alloc_bits[s] = alloc && (free_id == lookup_id_t'(s));
    assign answer_bits[s] = rsp_ok && (i_tlb_rsp.id == lookup_id_t'(s));
    assign joined = use_slot && (slot_id == lookup_id_t'(s));
    assign popped = i_piece_pop && i_pop_lookup && (i_pop_slot == lookup_id_t'(s));
    assign count_next = count_r[s] + COUNT_W'(joined) - COUNT_W'(popped);
    assign done_next = !alloc_bits[s] && (done_r[s] || answer_bits[s]);

    // Hold the page of the slot
    logic page_gclk;
    logic [VPN_W-1:0] vpn_r;
    logic store_r;

    avc_clock_gate #(
        .FLOPS(VPN_W + 1)
    ) u_page_gate (
        .i_clk    (i_clk),
        .i_enable (alloc_bits[s]),
        .i_test_en(i_test_en),
        .o_gclk   (page_gclk)
    );

    always_ff @(posedge page_gclk) begin
      vpn_r   <= vpn;
      store_r <= i_piece.store;
    end

    assign slot_vpn[s]   = vpn_r;
    assign slot_store[s] = store_r;

    // Hold the answer
    logic answer_gclk;
    logic [PPN_W-1:0] ppn_r;
    logic fault_r;
    logic access_r;

    avc_clock_gate #(
        .FLOPS(PPN_W + 2)
    ) u_answer_gate (
        .i_clk    (i_clk),
        .i_enable (answer_bits[s]),
        .i_test_en(i_test_en),
        .o_gclk   (answer_gclk)
    );

    always_ff @(posedge answer_gclk) begin
      ppn_r <= i_tlb_rsp.ppn;
      fault_r <= i_tlb_rsp.fault;
      access_r <= i_tlb_rsp.access;
    end

    // Free the slot once answered and unused
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[s]  <= 1'b0;
        done_r[s]   <= 1'b0;
        unsent_r[s] <= 1'b0;
        owed_r[s]   <= 1'b0;
        owner_r[s]  <= '0;
        count_r[s]  <= '0;
      end else begin
        valid_r[s] <= alloc_bits[s] || (valid_r[s] && !(done_next && (count_next == '0)));
        done_r[s] <= done_next;
        unsent_r[s] <= (alloc_bits[s] && !load_alloc)
            || (unsent_r[s] && !(load_unsent && (unsent_id == lookup_id_t'(s))));
        owed_r[s] <= (req_take && (req_r.id == lookup_id_t'(s))) || (owed_r[s] && !answer_bits[s]);
        if (alloc_bits[s]) owner_r[s] <= i_piece.rec;
        count_r[s] <= count_next;
      end
    end

    assign o_slot[s].done = done_r[s];
    assign o_slot[s].fault = fault_r;
    assign o_slot[s].access = access_r;
    assign o_slot[s].ppn = ppn_r;
  end

  // Track faults and busy records
  logic [NUM_RECORDS-1:0] fault_known_r;
  logic err_tlb_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r   <= 1'b0;
      fault_known_r <= '0;
      err_tlb_id_r  <= 1'b0;
    end else begin
      req_valid_r <= load_unsent || load_alloc || (req_valid_r && !req_take);
      for (int r = 0; r < NUM_RECORDS; r++) begin
        if (i_walk_start && (i_walk_start_rec == rec_idx_t'(r))) begin
          fault_known_r[r] <= 1'b0;
        end
        if (rsp_ok && i_tlb_rsp.fault && (owner_r[i_tlb_rsp.id] == rec_idx_t'(r))) begin
          fault_known_r[r] <= 1'b1;
        end
        if (push && i_piece.misaligned && (i_piece.rec == rec_idx_t'(r))) begin
          fault_known_r[r] <= 1'b1;
        end
      end
      err_tlb_id_r <= rsp_bad;
    end
  end

  always_comb begin
    o_rec_busy = '0;
    for (int s = 0; s < NUM_LOOKUPS; s++) begin
      if (valid_r[s]) o_rec_busy[owner_r[s]] = 1'b1;
    end
  end

  assign o_rec_fault_known = fault_known_r;
  assign o_err_tlb_id = err_tlb_id_r;

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  localparam int SLOT_FLOPS = 4 + REC_W + COUNT_W;
  localparam int UNGATED_FLOPS = NUM_LOOKUPS * SLOT_FLOPS + 1 + NUM_RECORDS + 1;

  int unsigned total_flops;
  int unsigned enabled_flops;

  int unsigned slot_total[NUM_LOOKUPS];
  int unsigned slot_enabled[NUM_LOOKUPS];

  for (genvar s = 0; s < NUM_LOOKUPS; s++) begin : gen_slot_flops
    assign slot_total[s] = gen_slot[s].u_page_gate.total_flops
        + gen_slot[s].u_answer_gate.total_flops;
    assign slot_enabled[s] = gen_slot[s].u_page_gate.enabled_flops
        + gen_slot[s].u_answer_gate.enabled_flops;
  end

  always_comb begin
    total_flops   = UNGATED_FLOPS + u_req_gate.total_flops;
    enabled_flops = UNGATED_FLOPS + u_req_gate.enabled_flops;
    for (int s = 0; s < NUM_LOOKUPS; s++) begin
      total_flops += slot_total[s];
      enabled_flops += slot_enabled[s];
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_valid_r && !i_tlb_req_ready |=> req_valid_r && $stable(
      req_r
  ));

  a_request_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_valid_r |-> valid_r[req_r.id] && !owed_r[req_r.id] && !done_r[req_r.id]
      && !unsent_r[req_r.id]);

  a_alloc_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc |-> !valid_r[free_id] && !owed_r[free_id] && (count_r[free_id] == '0));

  a_owed_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (owed_r & ~valid_r) == '0);

  a_unsent_not_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (unsent_r & (owed_r | done_r | ~valid_r)) == '0);

  a_one_page_per_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit_bits));

  a_pop_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_piece_pop && i_pop_lookup |-> valid_r[i_pop_slot] && (count_r[i_pop_slot] != '0));

  a_tlb_id_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tlb_rsp_valid |-> owed_r[i_tlb_rsp.id]);

  a_push_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_queue_push |-> i_queue_ready);

  for (genvar s = 0; s < NUM_LOOKUPS; s++) begin : gen_slot_checks
    a_count_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r[s]) <= PIECE_DEPTH);

    a_idle_slot_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !valid_r[s] |-> (count_r[s] == '0) && !owed_r[s] && !unsent_r[s]);
  end

`endif

endmodule
