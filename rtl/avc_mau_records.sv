// Memory instruction records

module avc_mau_records
  import avc_pkg::*;
  import avc_mau_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input logic        i_alloc,
    input rec_idx_t    i_alloc_rec,
    input mau_record_t i_alloc_record,
    input logic        i_alloc_start_wait,

    input logic     i_start_valid,
    input rec_idx_t i_start_rec,
    input vaddr_t   i_start_addr,

    output logic     o_free_valid,
    output rec_idx_t o_free_rec,

    // Only the tags, kinds and stop elements of the notices are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          i_kill_valid,
    input logic        [NUM_ENTRIES-1:0] i_kill_mask,
    input logic                          i_ans_event_valid,
    input answer_t                       i_ans_event,
    input logic                          i_irq_accept_valid,
    input irq_accept_t                   i_irq_accept,
    input logic                          i_rel_valid,
    input release_t                      i_rel,
    input logic                          i_ret_valid,
    input retire_t                       i_ret,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic     i_walk_end,
    input rec_idx_t i_walk_end_rec,

    input logic [NUM_RECORDS-1:0] i_xlate_rec_busy,
    input logic [NUM_RECORDS-1:0] i_access_rec_busy,
    input logic [NUM_RECORDS-1:0] i_opnd_rec_busy,

    output mau_record_t                   o_rec      [NUM_RECORDS],
    output rec_state_t                    o_rec_state[NUM_RECORDS],
    output logic        [NUM_RECORDS-1:0] o_rec_older[NUM_RECORDS],

    output logic [NUM_RECORDS-1:0] o_rec_kill_now,
    output logic [NUM_RECORDS-1:0] o_rec_stop_now,

    output logic [NUM_ENTRIES-1:0] o_drain_killed,

    output logic     o_walk_valid,
    output rec_idx_t o_walk_rec,
    output logic     o_walk_next_valid,
    output rec_idx_t o_walk_next_rec
);

  localparam int DRAIN_W = $clog2(KILL_DRAIN);
  localparam int FIELDS_BITS = $bits(mau_record_t) - VA_W;

  logic [NUM_RECORDS-1:0] valid_r;
  logic [NUM_RECORDS-1:0] dead_r;
  logic [NUM_RECORDS-1:0] retired_r;
  logic [NUM_RECORDS-1:0] walk_done_r;
  logic [NUM_RECORDS-1:0] start_ready_r;
  logic [NUM_RECORDS-1:0] stop_valid_r;
  logic [NUM_RECORDS-1:0] report_cut_r;
  logic [VL_W-1:0] stop_r[NUM_RECORDS];
  logic [VL_W-1:0] release_limit_r[NUM_RECORDS];

  // Decode the allocation and the start write
  logic [NUM_RECORDS-1:0] alloc_onehot;
  logic [NUM_RECORDS-1:0] start_onehot;

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      alloc_onehot[r] = i_alloc && (i_alloc_rec == rec_idx_t'(r));
      start_onehot[r] = i_start_valid && (i_start_rec == rec_idx_t'(r));
    end
  end

  // Store the record fields
  // The start address has its own gate, because the multiply writes it two cycles after the
  // other fields of a record with vstart > 0.
  for (genvar r = 0; r < NUM_RECORDS; r++) begin : g_store
    logic fields_gclk;
    logic start_gclk;
    mau_record_t fields_r;
    vaddr_t start_r;

    avc_clock_gate #(
        .FLOPS(FIELDS_BITS)
    ) u_fields_gate (
        .i_clk    (i_clk),
        .i_enable (alloc_onehot[r]),
        .i_test_en(i_test_en),
        .o_gclk   (fields_gclk)
    );

    avc_clock_gate #(
        .FLOPS(VA_W)
    ) u_start_gate (
        .i_clk    (i_clk),
        .i_enable (alloc_onehot[r] || start_onehot[r]),
        .i_test_en(i_test_en),
        .o_gclk   (start_gclk)
    );

    always_ff @(posedge fields_gclk) begin
      fields_r <= i_alloc_record;
    end

    always_ff @(posedge start_gclk) begin
      start_r <= alloc_onehot[r] ? i_alloc_record.start : i_start_addr;
    end

    always_comb begin
      o_rec[r] = fields_r;
      o_rec[r].start = start_r;
    end
  end

  // Keep the program order
  // Row r holds the records that were valid when r was taken, and taking a record clears its
  // column, so a stale bit of a freed record never reads as older.
  logic [NUM_RECORDS-1:0] older_r[NUM_RECORDS];
  logic older_gclk;

  avc_clock_gate #(
      .FLOPS(NUM_RECORDS * NUM_RECORDS)
  ) u_older_gate (
      .i_clk    (i_clk),
      .i_enable (i_alloc),
      .i_test_en(i_test_en),
      .o_gclk   (older_gclk)
  );

  always_ff @(posedge older_gclk) begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (alloc_onehot[r]) begin
        older_r[r] <= valid_r & ~alloc_onehot;
      end else begin
        older_r[r] <= older_r[r] & ~alloc_onehot;
      end
    end
  end

  assign o_rec_older = older_r;

  // Pick a free record
  // A record freed in this cycle takes a new instruction in the same cycle, so
  // that a record's last cycle and its next first cycle can meet.
  logic [NUM_RECORDS-1:0] free_now;
  logic [NUM_RECORDS-1:0] open_rec;

  assign open_rec = ~valid_r | free_now;

  always_comb begin
    o_free_valid = open_rec != '0;
    o_free_rec   = '0;
    for (int r = NUM_RECORDS - 1; r >= 0; r--) begin
      if (open_rec[r]) o_free_rec = rec_idx_t'(r);
    end
  end

  // Find the record at the walk
  logic [NUM_RECORDS-1:0] walk_pending;
  logic [NUM_RECORDS-1:0] walk_oldest;
  logic [NUM_RECORDS-1:0] walk_serving;
  rec_idx_t walk_rec;

  assign walk_pending = valid_r & ~walk_done_r;

  always_comb begin
    walk_rec = '0;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      walk_oldest[r] = walk_pending[r] && ((older_r[r] & walk_pending) == '0);
      if (walk_oldest[r]) walk_rec = rec_idx_t'(r);
    end
  end

  assign o_walk_rec   = walk_rec;
  assign o_walk_valid = (walk_pending != '0) && start_ready_r[walk_rec];

  // Find the record after it
  // The walk reads the next record's mask, index and start while it finishes the current one.
  logic [NUM_RECORDS-1:0] next_pending;
  logic [NUM_RECORDS-1:0] next_oldest;
  rec_idx_t next_rec;

  assign next_pending = walk_pending & ~walk_oldest;

  always_comb begin
    next_rec = '0;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      next_oldest[r] = next_pending[r] && ((older_r[r] & next_pending) == '0);
      if (next_oldest[r]) next_rec = rec_idx_t'(r);
    end
  end

  assign o_walk_next_rec   = next_rec;
  assign o_walk_next_valid = (next_pending != '0) && start_ready_r[next_rec];

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      walk_serving[r] = o_walk_valid && (walk_rec == rec_idx_t'(r));
    end
  end

  // Match the notices to live records
  // A retire record applies first, so a kill in the same cycle names the instruction
  // dispatched into the freed VCU slot and leaves the retired record alone.
  logic [NUM_RECORDS-1:0] live;
  logic [NUM_RECORDS-1:0] ret_hit;
  logic [NUM_RECORDS-1:0] live_after_ret;
  logic event_stop;
  logic irq_stop;
  logic [VL_W-1:0] event_value;
  logic [VL_W-1:0] irq_value;
  logic [NUM_RECORDS-1:0] event_hit;
  logic [NUM_RECORDS-1:0] irq_hit;

  assign event_stop = i_ans_event_valid
      && (i_ans_event.kind == ANS_TRAP || i_ans_event.kind == ANS_TRIM);
  assign event_value = (i_ans_event.kind == ANS_TRAP) ? VL_W'(i_ans_event.vstart) : i_ans_event.vl;
  assign irq_stop = i_irq_accept_valid && !i_irq_accept.after && !i_irq_accept.idle;
  assign irq_value = VL_W'(i_irq_accept.vstart);

  logic [VL_W-1:0] stop_value_now[NUM_RECORDS];
  logic [NUM_RECORDS-1:0] release_now;
  logic [VL_W-1:0] release_value_now[NUM_RECORDS];

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      live[r] = valid_r[r] && !dead_r[r] && !retired_r[r];
      ret_hit[r] = i_ret_valid && live[r] && (o_rec[r].tag == i_ret.tag);
      live_after_ret[r] = live[r] && !ret_hit[r];
      o_rec_kill_now[r] = i_kill_valid && live_after_ret[r] && i_kill_mask[o_rec[r].tag];
      event_hit[r] = event_stop && live_after_ret[r] && (o_rec[r].tag == i_ans_event.tag);
      irq_hit[r] = irq_stop && live_after_ret[r] && (o_rec[r].tag == i_irq_accept.tag);
      o_rec_stop_now[r] = event_hit[r] || irq_hit[r];
      if (event_hit[r] && irq_hit[r]) begin
        stop_value_now[r] = (event_value < irq_value) ? event_value : irq_value;
      end else begin
        stop_value_now[r] = event_hit[r] ? event_value : irq_value;
      end
      release_now[r] = i_rel_valid && live_after_ret[r] && (o_rec[r].tag == i_rel.tag);
      release_value_now[r] = i_rel.limit;
    end
  end

  // Apply the notices that name a new record's tag
  logic new_event;
  logic new_irq;
  logic new_stop;
  logic new_release;
  logic [VL_W-1:0] new_stop_value;

  assign new_event = event_stop && (i_ans_event.tag == i_alloc_record.tag);
  assign new_irq = irq_stop && (i_irq_accept.tag == i_alloc_record.tag);
  assign new_stop = new_event || new_irq;
  assign new_release = i_rel_valid && (i_rel.tag == i_alloc_record.tag);

  always_comb begin
    if (new_event && new_irq) begin
      new_stop_value = (event_value < irq_value) ? event_value : irq_value;
    end else begin
      new_stop_value = new_event ? event_value : irq_value;
    end
  end

  // Free the records that are done
  assign free_now = valid_r & walk_done_r & ~i_xlate_rec_busy & ~i_access_rec_busy
      & ~i_opnd_rec_busy;

  // Update the record state
  // A record killed or stopped while the walk is not on it has nothing in flight, so its walk
  // ends here. The walk ends the record that it serves.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      dead_r <= '0;
      retired_r <= '0;
      walk_done_r <= '0;
      start_ready_r <= '0;
      stop_valid_r <= '0;
      report_cut_r <= '0;
      for (int r = 0; r < NUM_RECORDS; r++) begin
        stop_r[r] <= '0;
        release_limit_r[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RECORDS; r++) begin
        if (alloc_onehot[r]) begin
          valid_r[r] <= 1'b1;
          dead_r[r] <= 1'b0;
          retired_r[r] <= 1'b0;
          walk_done_r[r] <= 1'b0;
          start_ready_r[r] <= !i_alloc_start_wait;
          stop_valid_r[r] <= new_stop;
          report_cut_r[r] <= new_stop;
          stop_r[r] <= new_stop_value;
          release_limit_r[r] <= new_release ? i_rel.limit : VL_W'(i_alloc_record.vstart);
        end else begin
          if (free_now[r]) valid_r[r] <= 1'b0;
          if (o_rec_kill_now[r]) dead_r[r] <= 1'b1;
          if (ret_hit[r]) retired_r[r] <= 1'b1;
          if ((i_walk_end && i_walk_end_rec == rec_idx_t'(r))
              || ((o_rec_kill_now[r] || o_rec_stop_now[r]) && !walk_serving[r])) begin
            walk_done_r[r] <= 1'b1;
          end
          if (start_onehot[r]) start_ready_r[r] <= 1'b1;
          if (o_rec_stop_now[r]) begin
            stop_valid_r[r] <= 1'b1;
            if (!stop_valid_r[r] || stop_value_now[r] < stop_r[r]) begin
              stop_r[r] <= stop_value_now[r];
            end
          end
          if (o_rec_stop_now[r] || o_rec_kill_now[r]) report_cut_r[r] <= 1'b1;
          if (release_now[r]) release_limit_r[r] <= release_value_now[r];
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      o_rec_state[r] = '0;
      o_rec_state[r].valid = valid_r[r];
      o_rec_state[r].dead = dead_r[r];
      o_rec_state[r].retired = retired_r[r];
      o_rec_state[r].walk_done = walk_done_r[r];
      o_rec_state[r].stop_valid = stop_valid_r[r];
      o_rec_state[r].stop = stop_r[r];
      o_rec_state[r].release_limit = release_limit_r[r];
      o_rec_state[r].report_cut = report_cut_r[r];
    end
  end

  // Track the drain window
  // Every tag named since the window opened stays killed until the window closes, because a
  // broadcast inside the window starts it again and the VCU holds dispatch until then.
  logic [DRAIN_W-1:0] drain_count_r;
  logic [NUM_ENTRIES-1:0] drain_mask_r;
  logic [NUM_ENTRIES-1:0] window_mask;

  assign window_mask = (drain_count_r != '0) ? drain_mask_r : '0;
  assign o_drain_killed = window_mask | (i_kill_valid ? i_kill_mask : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_count_r <= '0;
      drain_mask_r  <= '0;
    end else if (i_kill_valid) begin
      drain_count_r <= DRAIN_W'(KILL_DRAIN - 1);
      drain_mask_r  <= o_drain_killed;
    end else if (drain_count_r != '0) begin
      drain_count_r <= drain_count_r - DRAIN_W'(1);
    end
  end

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Record flags, stops, release limits and the drain window
  localparam int UNGATED_FLOPS = 7 * NUM_RECORDS + 2 * VL_W * NUM_RECORDS + DRAIN_W + NUM_ENTRIES;

  int unsigned total_flops;
  int unsigned enabled_flops;
  int unsigned record_total  [NUM_RECORDS];
  int unsigned record_enabled[NUM_RECORDS];

  for (genvar r = 0; r < NUM_RECORDS; r++) begin : g_record_count
    assign record_total[r] = g_store[r].u_fields_gate.total_flops
        + g_store[r].u_start_gate.total_flops;
    assign record_enabled[r] = g_store[r].u_fields_gate.enabled_flops
        + g_store[r].u_start_gate.enabled_flops;
  end

  always_comb begin
    total_flops   = UNGATED_FLOPS + u_older_gate.total_flops;
    enabled_flops = UNGATED_FLOPS + u_older_gate.enabled_flops;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      total_flops += record_total[r];
      enabled_flops += record_enabled[r];
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_RECORDS-1:0] live_of_tag[NUM_ENTRIES];

  always_comb begin
    for (int t = 0; t < NUM_ENTRIES; t++) begin
      for (int r = 0; r < NUM_RECORDS; r++) begin
        live_of_tag[t][r] = live[r] && (o_rec[r].tag == vcu_tag_t'(t));
      end
    end
  end

  for (genvar t = 0; t < NUM_ENTRIES; t++) begin : g_tag_checks
    a_one_live_record_per_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(live_of_tag[t]));
  end

  a_alloc_to_free_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !valid_r[i_alloc_rec] || free_now[i_alloc_rec]);

  a_start_to_waiting_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid |-> valid_r[i_start_rec] && !start_ready_r[i_start_rec]
      && !(i_alloc && i_alloc_rec == i_start_rec));

  a_walk_end_of_walk_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_end |-> o_walk_valid && i_walk_end_rec == walk_rec);

  a_walk_record_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_valid && !(i_walk_end && i_walk_end_rec == walk_rec) |=> o_walk_valid
      && o_walk_rec == $past(
      walk_rec
  ));

  a_notice_names_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      ret_hit
  ) && $onehot0(
      event_hit
  ) && $onehot0(
      irq_hit
  ) && $onehot0(
      release_now
  ));

  a_freed_record_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (free_now != '0) |-> ((free_now & ~walk_done_r) == '0));

  a_release_to_valid_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_now & ~valid_r) == '0);

  for (genvar r = 0; r < NUM_RECORDS; r++) begin : g_record_checks
    a_release_grows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        release_now[r] |-> release_value_now[r] >= release_limit_r[r]);
  end

  a_new_record_tag_not_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> (live_of_tag[i_alloc_record.tag] & ~ret_hit) == '0);

  a_retired_record_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rec_kill_now & retired_r) == '0);
`endif

endmodule
