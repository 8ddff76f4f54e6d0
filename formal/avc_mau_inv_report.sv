// Report invariants of the memory address unit

module avc_mau_inv_report
  import avc_pkg::*;
  import avc_mau_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Shadow records
    input logic     [NUM_RECORDS-1:0] i_held,
    input vcu_tag_t                   i_tag       [NUM_RECORDS],
    input logic     [NUM_RECORDS-1:0] i_retired,
    input logic     [NUM_RECORDS-1:0] i_dead,
    input logic     [NUM_RECORDS-1:0] i_stop_valid,
    input logic     [       VL_W-1:0] i_stop      [NUM_RECORDS],
    input logic     [            1:0] i_kill_age  [NUM_RECORDS],

    // Records of the block
    // verilator lint_off UNUSEDSIGNAL
    input mau_record_t                   i_rec       [NUM_RECORDS],
    input rec_state_t                    i_rec_state [NUM_RECORDS],
    // verilator lint_on UNUSEDSIGNAL
    input logic        [NUM_RECORDS-1:0] i_rec_older [NUM_RECORDS],
    input logic                          i_walk_valid,
    input rec_idx_t                      i_walk_rec,

    // Drain window
    input logic [$clog2(KILL_DRAIN)-1:0] i_drain_count,
    input logic [       NUM_ENTRIES-1:0] i_drain_mask,

    // Walk
    input logic     i_walk_busy,
    input rec_idx_t i_walk_busy_rec,

    // Piece queue
    // verilator lint_off UNUSEDSIGNAL
    input piece_idx_t                   i_queue_head,
    input piece_idx_t                   i_queue_tail,
    input logic       [      PIECE_W:0] i_queue_count,
    input logic       [PIECE_DEPTH-1:0] i_entry_valid,
    input piece_t                       i_entry_piece[PIECE_DEPTH],
    input logic       [PIECE_DEPTH-1:0] i_report_owed,
    // verilator lint_on UNUSEDSIGNAL

    // Registered reports
    input logic     [XLATE_PORTS-1:0] i_report_valid,
    input rec_idx_t                   i_report_rec  [XLATE_PORTS],
    // verilator lint_off UNUSEDSIGNAL
    input xlate_t   [XLATE_PORTS-1:0] i_report,
    // verilator lint_on UNUSEDSIGNAL

    output logic o_shadow_matches,
    output logic o_order_total,
    output logic o_tags_apart,
    output logic o_walk_held,
    output logic o_queue_held,
    output logic o_report_held
);

  // Shadow against the record state
  always_comb begin
    o_shadow_matches = 1'b1;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (i_rec_state[r].valid && !(i_held[r] && i_tag[r] == i_rec[r].tag
          && i_retired[r] == i_rec_state[r].retired && i_dead[r] == i_rec_state[r].dead
          && i_stop_valid[r] == i_rec_state[r].stop_valid
          && (!i_stop_valid[r] || i_stop[r] == i_rec_state[r].stop))) begin
        o_shadow_matches = 1'b0;
      end
    end
  end

  // One reporting record a tag
  // A record killed in the last two cycles still takes reports, and the drain window keeps its
  // tag from a new record until then.
  logic [NUM_RECORDS-1:0] matchable;

  always_comb begin
    o_tags_apart = 1'b1;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      matchable[r] = i_rec_state[r].valid && !i_retired[r] && !i_stop_valid[r]
          && (!i_dead[r] || i_kill_age[r] < 2);
      if (i_rec_state[r].valid && i_dead[r] && i_kill_age[r] < 2
          && !(32'(i_drain_count) + 32'(i_kill_age[r]) >= KILL_DRAIN - 1
          && i_drain_mask[i_tag[r]])) begin
        o_tags_apart = 1'b0;
      end
    end
    for (int r = 0; r < NUM_RECORDS; r++) begin
      for (int s = 0; s < NUM_RECORDS; s++) begin
        if (r != s && matchable[r] && matchable[s] && i_tag[r] == i_tag[s]) o_tags_apart = 1'b0;
      end
    end
  end

  // Program order among held records
  always_comb begin
    o_order_total = 1'b1;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      for (int s = 0; s < NUM_RECORDS; s++) begin
        if (i_rec_state[r].valid && i_rec_state[s].valid
            && (r == s ? i_rec_older[r][s] : i_rec_older[r][s] == i_rec_older[s][r])) begin
          o_order_total = 1'b0;
        end
      end
    end
  end

  // Walking record held, pending and oldest
  logic [NUM_RECORDS-1:0] pending;

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      pending[r] = i_rec_state[r].valid && !i_rec_state[r].walk_done;
    end
    o_walk_held = !i_walk_busy || (pending[i_walk_busy_rec] && i_walk_valid
        && i_walk_rec == i_walk_busy_rec && (i_rec_older[i_walk_busy_rec] & pending) == '0);
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (i_walk_busy && pending[r] && rec_idx_t'(r) != i_walk_busy_rec
          && !i_rec_older[r][i_walk_busy_rec]) begin
        o_walk_held = 1'b0;
      end
    end
  end

  // Queued pieces of held records, from the head up
  always_comb begin
    o_queue_held = i_queue_count <= (PIECE_W + 1)'(PIECE_DEPTH)
        && i_queue_tail == i_queue_head + piece_idx_t'(i_queue_count);
    for (int e = 0; e < PIECE_DEPTH; e++) begin
      piece_idx_t age;
      age = piece_idx_t'(e) - i_queue_head;
      if (i_entry_valid[e] != ({1'b0, age} < i_queue_count)) o_queue_held = 1'b0;
    end
    for (int e = 0; e < PIECE_DEPTH; e++) begin
      if (i_report_owed[e] && !i_entry_valid[e]) o_queue_held = 1'b0;
      if (i_entry_valid[e] && !i_rec_state[i_entry_piece[e].rec].valid) o_queue_held = 1'b0;
    end
  end

  // Registered reports of held records
  always_comb begin
    o_report_held = 1'b1;
    for (int p = 0; p < XLATE_PORTS; p++) begin
      if (i_report_valid[p] && !(i_rec_state[i_report_rec[p]].valid
          && i_report[p].tag == i_rec[i_report_rec[p]].tag)) begin
        o_report_held = 1'b0;
      end
    end
  end

  a_shadow_matches :
  assert property (@(posedge i_clk) !i_rst_n || o_shadow_matches);
  a_order_total :
  assert property (@(posedge i_clk) !i_rst_n || o_order_total);
  a_tags_apart :
  assert property (@(posedge i_clk) !i_rst_n || o_tags_apart);
  a_walk_held :
  assert property (@(posedge i_clk) !i_rst_n || o_walk_held);
  a_queue_held :
  assert property (@(posedge i_clk) !i_rst_n || o_queue_held);
  a_report_held :
  assert property (@(posedge i_clk) !i_rst_n || o_report_held);

endmodule
