// Formal harness of the reduced build

module avc_vcu_formal
  import avc_pkg::*;
// The size parameters shadow the package sizes that give their defaults.
/* verilator lint_off VARHIDDEN */
#(
    parameter int NUM_ENTRIES = 4,
    parameter int VLEN = 32,
    parameter int MAX_GROUPS = 2,
    parameter int MAX_ELEMS = 8,
    parameter int PROGRESS_BOUND = 8,
    // Assume the lemmas, which the other tasks prove, instead of asserting them
    parameter bit ASSUME_LEMMAS = 1'b0
)
/* verilator lint_on VARHIDDEN */
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input logic        i_disp_valid,
    input dispatch_t   i_disp,
    input logic        i_resolve_valid,
    input scalar_tag_t i_resolve_stag,
    input logic        i_flush_valid,
    input scalar_tag_t i_flush_stag,

    input logic       [    NUM_FUS-1:0] i_wr_req_valid,
    input write_req_t [    NUM_FUS-1:0] i_wr_req,
    input logic       [    NUM_FUS-1:0] i_cpl_valid,
    input complete_t  [    NUM_FUS-1:0] i_cpl,
    input logic       [XLATE_PORTS-1:0] i_xlate_valid,
    input xlate_t     [XLATE_PORTS-1:0] i_xlate,

    input logic        i_flagq_valid,
    input scalar_tag_t i_flagq_stag,
    input logic        i_irq_pending,
    input logic        i_wake_valid,
    input wake_t       i_wake,

    input logic [  NUM_FUS-1:0] i_fu_ce_ack,
    input logic [NUM_LANES-1:0] i_lane_ce_ack,

    // Base of the 64-tag window that holds every scalar tag in flight
    input scalar_tag_t i_window
);

  localparam int TAG_BITS = $clog2(NUM_ENTRIES);
  localparam int TAG_ELEM_W = $clog2(MAX_ELEMS);
  localparam int DEPTH = NUM_ENTRIES + 1;
  localparam int COUNT_W = $clog2(NUM_ENTRIES + 2);

  // Block outputs
  logic o_disp_ready;
  vcu_tag_t o_disp_tag;
  logic [NUM_FUS-1:0] o_wr_grant;
  logic [NUM_FUS-1:0][VL_W-1:0] o_wr_elem_limit;
  logic o_ans_valid;
  scalar_tag_t o_ans_stag;
  logic o_ans_event_valid;
  answer_t o_ans_event;
  logic o_ret_valid;
  retire_t o_ret;
  logic o_kill_valid;
  logic [NUM_ENTRIES-1:0] o_kill_mask;
  logic o_rel_valid;
  release_t o_rel;
  logic [NUM_ENTRIES-1:0] o_chain_live;
  logic [NUM_ENTRIES-1:0][MAX_GROUPS-1:0] o_chain_groups;
  logic o_flagq_settled;
  logic o_irq_accept_valid;
  irq_accept_t o_irq_accept;
  logic [NUM_FUS-1:0] o_fu_ce_req;
  logic [NUM_LANES-1:0] o_lane_ce_req;
  logic [ERR_W-1:0] o_err_status;

  avc_vcu #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .VLEN       (VLEN),
      .MAX_GROUPS (MAX_GROUPS),
      .MAX_ELEMS  (MAX_ELEMS)
  ) dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_test_en         (i_test_en),
      .i_disp_valid      (i_disp_valid),
      .i_disp            (i_disp),
      .o_disp_ready      (o_disp_ready),
      .o_disp_tag        (o_disp_tag),
      .i_resolve_valid   (i_resolve_valid),
      .i_resolve_stag    (i_resolve_stag),
      .i_flush_valid     (i_flush_valid),
      .i_flush_stag      (i_flush_stag),
      .i_wr_req_valid    (i_wr_req_valid),
      .i_wr_req          (i_wr_req),
      .o_wr_grant        (o_wr_grant),
      .o_wr_elem_limit   (o_wr_elem_limit),
      .i_cpl_valid       (i_cpl_valid),
      .i_cpl             (i_cpl),
      .i_xlate_valid     (i_xlate_valid),
      .i_xlate           (i_xlate),
      .o_ans_valid       (o_ans_valid),
      .o_ans_stag        (o_ans_stag),
      .o_ans_event_valid (o_ans_event_valid),
      .o_ans_event       (o_ans_event),
      .o_ret_valid       (o_ret_valid),
      .o_ret             (o_ret),
      .o_kill_valid      (o_kill_valid),
      .o_kill_mask       (o_kill_mask),
      .o_rel_valid       (o_rel_valid),
      .o_rel             (o_rel),
      .o_chain_live      (o_chain_live),
      .o_chain_groups    (o_chain_groups),
      .i_flagq_valid     (i_flagq_valid),
      .i_flagq_stag      (i_flagq_stag),
      .o_flagq_settled   (o_flagq_settled),
      .i_irq_pending     (i_irq_pending),
      .o_irq_accept_valid(o_irq_accept_valid),
      .o_irq_accept      (o_irq_accept),
      .i_wake_valid      (i_wake_valid),
      .i_wake            (i_wake),
      .o_fu_ce_req       (o_fu_ce_req),
      .i_fu_ce_ack       (i_fu_ce_ack),
      .o_lane_ce_req     (o_lane_ce_req),
      .i_lane_ce_ack     (i_lane_ce_ack),
      .o_err_status      (o_err_status)
  );

  // Shadow of the instructions in flight
  logic [COUNT_W-1:0] count;
  scalar_tag_t stag[DEPTH];
  logic [NUM_ENTRIES-1:0] live;
  logic [XLATE_PORTS-1:0] xlate_in_range;
  logic [XLATE_PORTS-1:0] xlate_fresh;
  logic [NUM_FUS-1:0] req_live;
  logic [NUM_FUS-1:0] req_fresh;
  logic [NUM_FUS-1:0] req_own_class;
  logic [NUM_FUS-1:0] cpl_live;
  logic [NUM_FUS-1:0] cpl_fresh;
  logic horizon_valid;
  scalar_tag_t horizon;
  logic disp_in_order;
  logic disp_fields;
  logic tags_in_table;
  logic stags_in_span;
  logic stags_in_window;
  logic retire_in_order;
  logic kill_in_order;
  logic room;
  logic release_below_stop;
  logic grant_behind_memory;
  logic flags_match;
  logic drain_window;
  logic idle_progress;
  logic idle_drained;

  avc_vcu_track #(
      .NUM_ENTRIES   (NUM_ENTRIES),
      .VLEN          (VLEN),
      .MAX_GROUPS    (MAX_GROUPS),
      .MAX_ELEMS     (MAX_ELEMS),
      .PROGRESS_BOUND(PROGRESS_BOUND)
  ) u_track (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_disp_valid         (i_disp_valid),
      .i_disp               (i_disp),
      .o_disp_ready         (o_disp_ready),
      .o_disp_tag           (o_disp_tag),
      .i_wr_req_valid       (i_wr_req_valid),
      .i_wr_req             (i_wr_req),
      .o_wr_grant           (o_wr_grant),
      .o_wr_elem_limit      (o_wr_elem_limit),
      .i_cpl_valid          (i_cpl_valid),
      .i_cpl                (i_cpl),
      .i_xlate_valid        (i_xlate_valid),
      .i_xlate              (i_xlate),
      .o_ans_event_valid    (o_ans_event_valid),
      .o_ans_event          (o_ans_event),
      .o_ret_valid          (o_ret_valid),
      .o_ret                (o_ret),
      .o_kill_valid         (o_kill_valid),
      .o_kill_mask          (o_kill_mask),
      .o_rel_valid          (o_rel_valid),
      .o_rel                (o_rel),
      .o_irq_accept_valid   (o_irq_accept_valid),
      .o_irq_accept         (o_irq_accept),
      .i_resolve_valid      (i_resolve_valid),
      .i_resolve_stag       (i_resolve_stag),
      .i_flush_valid        (i_flush_valid),
      .i_flush_stag         (i_flush_stag),
      .i_window             (i_window),
      .i_valid              (dut.valid),
      .i_resolved           (dut.resolved),
      .i_cleared            (dut.cleared),
      .i_settled            (dut.settled),
      .i_done_groups        (dut.done_groups),
      .i_drain              (dut.drain),
      .o_count              (count),
      .o_stag               (stag),
      .o_live               (live),
      .o_xlate_in_range     (xlate_in_range),
      .o_xlate_fresh        (xlate_fresh),
      .o_req_live           (req_live),
      .o_req_fresh          (req_fresh),
      .o_req_own_class      (req_own_class),
      .o_cpl_live           (cpl_live),
      .o_cpl_fresh          (cpl_fresh),
      .o_horizon_valid      (horizon_valid),
      .o_horizon            (horizon),
      .o_disp_in_order      (disp_in_order),
      .o_disp_fields        (disp_fields),
      .o_tags_in_table      (tags_in_table),
      .o_stags_in_span      (stags_in_span),
      .o_stags_in_window    (stags_in_window),
      .o_retire_in_order    (retire_in_order),
      .o_kill_in_order      (kill_in_order),
      .o_room               (room),
      .o_release_below_stop (release_below_stop),
      .o_grant_behind_memory(grant_behind_memory),
      .o_flags_match        (flags_match),
      .o_drain_window       (drain_window),
      .o_idle_progress      (idle_progress),
      .o_idle_drained       (idle_drained)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Place a scalar tag in the window
  function automatic logic [SCALAR_TAG_W-1:0] offset(scalar_tag_t tag, scalar_tag_t base);
    return tag - base;
  endfunction

  logic xlate_legal;
  logic cpl_legal;

  always_comb begin
    xlate_legal = 1'b1;
    for (int p = 0; p < XLATE_PORTS; p++) begin
      if (i_xlate_valid[p] && xlate_in_range[p] && !xlate_fresh[p]) xlate_legal = 1'b0;
    end
    cpl_legal = 1'b1;
    for (int f = 0; f < NUM_FUS; f++) begin
      if (i_cpl_valid[f] && cpl_live[f] && !cpl_fresh[f]) cpl_legal = 1'b0;
      if (i_wr_req_valid[f] && req_live[f] && !req_fresh[f]) cpl_legal = 1'b0;
    end
  end

  // Scalar core and reset
  a_reset_first :
  assume property (@(posedge i_clk) i_rst_n == started_r);
  a_function_mode :
  assume property (@(posedge i_clk) !i_test_en);
  a_tags_in_table :
  assume property (@(posedge i_clk) tags_in_table);
  a_disp_fields :
  assume property (@(posedge i_clk) disp_fields);
  a_stags_in_window :
  assume property (@(posedge i_clk) stags_in_window);
  a_disp_in_order :
  assume property (@(posedge i_clk) !i_disp_valid || disp_in_order);

  // Load-store unit
`ifdef ASSUME_LSU
  a_xlate_once :
  assume property (@(posedge i_clk) xlate_legal);
`endif

  // Functional units
  // Each FU requests writes only for entries of its own op class.
  logic requests_own_class;

  always_comb begin
    requests_own_class = 1'b1;
    for (int f = 0; f < NUM_FUS; f++) begin
      if (i_wr_req_valid[f] && req_live[f]
          && dut.entry[i_wr_req[f].tag[TAG_BITS-1:0]].op_class != op_class_e'(f)) begin
        requests_own_class = 1'b0;
      end
    end
  end

  a_fu_own_class :
  assume property (@(posedge i_clk) requests_own_class);

`ifdef ASSUME_FU
  a_cpl_once :
  assume property (@(posedge i_clk) cpl_legal);
`endif

  // Lemmas
  // Each lemma is asserted in the tasks that prove it. The progress proof assumes them, because
  // proving them again would need an induction deeper than its bound.

  // Lemmas of the order proof
  // These tie the shadow queue to the op table: the pending retire record first, then the
  // reserved entry, the table from the head, and the killed entries from the tail while their
  // broadcast is out. Induction needs them, because the queue alone admits unreachable states.
`ifdef LEMMA_ORDER
  localparam int ENTRY_BITS = $clog2(NUM_ENTRIES);

  typedef logic [ENTRY_BITS-1:0] index_t;

  index_t head;
  index_t behind_head;
  index_t tail;
  index_t reserved;
  logic [NUM_ENTRIES-1:0] valid;
  logic [NUM_ENTRIES-1:0] occupied;
  logic [COUNT_W-1:0] members;
  logic [COUNT_W-1:0] killed;
  logic [COUNT_W-1:0] pending;
  logic table_ok;
  logic queue_ok;
  logic stags_ok;
  logic kill_ok;

  assign head = dut.head[ENTRY_BITS-1:0];
  assign behind_head = head - index_t'(1);
  assign tail = dut.tail[ENTRY_BITS-1:0];
  assign reserved = dut.reserved_tag[ENTRY_BITS-1:0];
  assign valid = dut.valid;
  assign pending = COUNT_W'(o_ret_valid);

  always_comb begin
    members = '0;
    killed  = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      occupied[e] = dut.full || (dut.reserved_valid && reserved == index_t'(e))
          || (index_t'(index_t'(e) - head) < index_t'(tail - head));
      members = members + COUNT_W'(valid[e]);
      killed = killed + COUNT_W'(o_kill_valid && o_kill_mask[e]);
    end
    members = members - COUNT_W'(dut.reserved_valid);
    table_ok = valid == occupied && dut.full == (&valid)
        && (!dut.full || tail == (dut.reserved_valid ? reserved : head))
        && (!dut.reserved_valid || (valid[reserved] && dut.resolved[reserved] && dut.decided[reserved]
            && reserved == behind_head))
        && dut.u_squash.drain_r == (dut.u_squash.drain_count_r != '0)
        && 32'(dut.u_squash.drain_count_r) <= KILL_DRAIN
        && (!o_kill_valid || 32'(dut.u_squash.drain_count_r) == KILL_DRAIN)
        && (!o_ret_valid || o_ret.tag == vcu_tag_t'(behind_head))
        && (dut.resolved & ~valid) == '0;
  end

  // Expected tag at every queue position
  always_comb begin
    queue_ok = count == pending + COUNT_W'(dut.reserved_valid) + members + killed;
    stags_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      logic [COUNT_W-1:0] rank;
      index_t expected;
      logic in_table;
      rank = COUNT_W'(i) - pending;
      in_table = 1'b1;
      if (o_ret_valid && i == 0) begin
        expected = o_ret.tag[ENTRY_BITS-1:0];
        in_table = 1'b0;
      end else if (dut.reserved_valid && rank == '0) begin
        expected = reserved;
      end else begin
        rank = rank - COUNT_W'(dut.reserved_valid);
        if (rank < members) begin
          expected = head + index_t'(rank);
        end else begin
          expected = tail + index_t'(rank - members);
          in_table = 1'b0;
        end
      end
      if (COUNT_W'(i) < count) begin
        if (u_track.tag_r[i] != vcu_tag_t'(expected)) queue_ok = 1'b0;
        if (in_table && stag[i] != dut.entry[expected].stag) stags_ok = 1'b0;
        if (i + 1 < DEPTH && COUNT_W'(i + 1) < count && !(offset(
                stag[i], i_window
            ) < offset(
                stag[i+1], i_window
            ))) begin
          stags_ok = 1'b0;
        end
      end
    end
  end

  // Killed entries run from the rolled-back tail and are no longer valid
  always_comb begin
    logic [NUM_ENTRIES-1:0] run;
    run = '0;
    for (int m = 0; m < NUM_ENTRIES; m++) begin
      if (COUNT_W'(m) < killed) run[tail+index_t'(m)] = 1'b1;
    end
    kill_ok = !o_kill_valid || (o_kill_mask == run && (o_kill_mask & valid) == '0);
  end

  if (ASSUME_LEMMAS) begin : g_table_assumed
    l_table :
    assume property (@(posedge i_clk) !i_rst_n || table_ok);
  end else begin : g_table_proved
    l_table :
    assert property (@(posedge i_clk) !i_rst_n || table_ok);
  end
  if (ASSUME_LEMMAS) begin : g_queue_assumed
    l_queue :
    assume property (@(posedge i_clk) !i_rst_n || queue_ok);
  end else begin : g_queue_proved
    l_queue :
    assert property (@(posedge i_clk) !i_rst_n || queue_ok);
  end
  if (ASSUME_LEMMAS) begin : g_stags_assumed
    l_stags :
    assume property (@(posedge i_clk) !i_rst_n || stags_ok);
  end else begin : g_stags_proved
    l_stags :
    assert property (@(posedge i_clk) !i_rst_n || stags_ok);
  end
  if (ASSUME_LEMMAS) begin : g_kill_assumed
    l_kill :
    assume property (@(posedge i_clk) !i_rst_n || kill_ok);
  end else begin : g_kill_proved
    l_kill :
    assert property (@(posedge i_clk) !i_rst_n || kill_ok);
  end
`endif

  // Lemmas of the interrupt request
  // No entry is decided or parked while a request is under way, and the accept's kill mask is
  // the suffix of the table after the chosen point, or the whole table when nothing has written.
  // An entry that has written is resolved, so a flush in a hold cycle never removes the point.
`ifdef LEMMA_IRQ
  logic irq_ok;
  logic [6:0] irq_bad;

  always_comb begin
    logic [TAG_BITS-1:0] irq_head;
    logic [TAG_BITS-1:0] point;
    logic [NUM_ENTRIES-1:0] suffix;
    irq_head = dut.head[TAG_BITS-1:0];
    point = dut.u_irq_ctrl.point_index_r;
    irq_bad = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      suffix[e] = dut.valid[e] && (!dut.u_irq_ctrl.found_r
          || TAG_BITS'(TAG_BITS'(e) - irq_head) > TAG_BITS'(point - irq_head));
      if (dut.u_irq_ctrl.written[e] && !dut.resolved[e]) irq_bad[0] = 1'b1;
    end
    if (dut.u_irq_ctrl.hold_r != (dut.u_irq_ctrl.phase_r != 2'd0)
        || dut.u_irq_ctrl.accept_r != (dut.u_irq_ctrl.phase_r == 2'd3)) begin
      irq_bad[1] = 1'b1;
    end
    if (dut.u_irq_ctrl.phase_r != 2'd0 && ((dut.valid & dut.decided) != '0 || dut.reserved_valid)) begin
      irq_bad[2] = 1'b1;
    end
    if ((dut.u_irq_ctrl.phase_r == 2'd2 || dut.u_irq_ctrl.phase_r == 2'd3) && dut.u_irq_ctrl.found_r
        && !(dut.valid[point] && dut.resolved[point])) begin
      irq_bad[3] = 1'b1;
    end
    if (dut.u_irq_ctrl.phase_r == 2'd3 && !(dut.u_irq_ctrl.point_mask_r == suffix
        && (!dut.u_irq_ctrl.stop_mark_r || (dut.u_irq_ctrl.found_r
        && dut.u_irq_ctrl.stop_r < dut.stop[point]
        && (dut.entry[point].op_class != FU_STORE
        || dut.u_irq_ctrl.stop_r == dut.u_write_grant.release_limit_r[point]))))) begin
      irq_bad[4] = 1'b1;
    end
    if (dut.u_irq_ctrl.phase_r == 2'd3 && !(o_irq_accept.idle || o_irq_accept.after
        || (o_irq_accept.tag == vcu_tag_t'(point) && (!dut.u_irq_ctrl.stop_mark_r
        || o_irq_accept.vstart == dut.u_irq_ctrl.stop_r[VSTART_W-1:0])))) begin
      irq_bad[5] = 1'b1;
    end
`ifdef LEMMA_XLATE
    // The accept's vstart covers what the store has released
    if (dut.u_irq_ctrl.phase_r == 2'd3 && !o_irq_accept.idle && !o_irq_accept.after
        && VL_W'(o_irq_accept.vstart) < u_track.record_r[point].released) begin
      irq_bad[6] = 1'b1;
    end
`endif
  end

  assign irq_ok = irq_bad == '0;

  if (ASSUME_LEMMAS) begin : g_irq_assumed
    l_irq :
    assume property (@(posedge i_clk) !i_rst_n || irq_ok);
  end else begin : g_irq_proved
    l_irq :
    assert property (@(posedge i_clk) !i_rst_n || irq_ok);
  end
`endif

  // Lemmas of the translation state
  // Each memory entry's bitmap, frontier and fault record agree with the reports the shadow has
  // seen, the release limit stays at or below the frontier, and a decided stop is the recorded
  // fault. A bitmap is stale in the cycle after dispatch, until its start value is written.
`ifdef LEMMA_XLATE
  logic xlate_ok;
  logic [37:0] xlate_bad;

  always_comb begin
    xlate_bad = '0;
    for (int t = 0; t < NUM_ENTRIES; t++) begin
      logic [MAX_ELEMS-1:0] range;
      logic [MAX_ELEMS-1:0] bits;
      logic [VL_W-1:0] vstart;
      logic [VL_W-1:0] evl;
      logic [VL_W-1:0] frontier;
      logic stale;

      vstart = VL_W'(u_track.record_r[t].vstart);
      evl = u_track.record_r[t].evl;
      frontier = dut.u_xlate_track.frontier_r[t];
      bits = dut.u_xlate_track.bitmap_r[t];
      stale = dut.u_xlate_track.init_r && dut.u_xlate_track.init_tag_r == vcu_tag_t'(t);
      for (int j = 0; j < MAX_ELEMS; j++) begin
        range[j] = VL_W'(j) >= vstart && VL_W'(j) < evl;
      end

      // Shadow bookkeeping
      if ((u_track.record_r[t].cleared & ~u_track.record_r[t].reported) != '0) xlate_bad[0] = 1'b1;
      if (32'(evl) > MAX_ELEMS) xlate_bad[18] = 1'b1;
      for (int j = 0; j < MAX_ELEMS; j++) begin
        if (range[j] && VL_W'(j) < u_track.record_r[t].released && !u_track.record_r[t].cleared[j]) begin
          xlate_bad[19] = 1'b1;
        end
      end
`ifdef LEMMA_FAULT
      if (u_track.record_r[t].fault_seen
          && !(u_track.record_r[t].reported[u_track.record_r[t].fault_min[TAG_ELEM_W-1:0]]
          && !u_track.record_r[t].cleared[u_track.record_r[t].fault_min[TAG_ELEM_W-1:0]]
          && u_track.record_r[t].fault_min < evl && u_track.record_r[t].fault_min >= vstart)) begin
        xlate_bad[1] = 1'b1;
      end
`endif

      if (dut.valid[t]) begin
        // Fields written at dispatch
        if (dut.u_xlate_track.vstart_r[t] != u_track.record_r[t].vstart
            || dut.u_xlate_track.evl_r[t] != evl
            || dut.u_xlate_track.mem_r[t] != u_track.record_r[t].memory
            || dut.entry[t].nf_m1 != u_track.record_r[t].nf_m1
            || dut.entry[t].eew != u_track.record_r[t].eew
            || (dut.entry[t].op_class == FU_LOAD) != u_track.record_r[t].load
            || (dut.entry[t].op_class inside {FU_LOAD, FU_STORE}) != u_track.record_r[t].memory) begin
          xlate_bad[2] = 1'b1;
        end

        // Cleared elements and the frontier
        if (u_track.record_r[t].memory && !stale) begin
          if ((bits & range & ~u_track.record_r[t].cleared) != '0) xlate_bad[3] = 1'b1;
          if (vstart < evl && (~range & ~bits) != '0) xlate_bad[25] = 1'b1;
          for (int j = 0; j < MAX_ELEMS; j++) begin
            if (range[j] && VL_W'(j) < frontier && !bits[j]) xlate_bad[4] = 1'b1;
          end
        end
        if (frontier > evl || (frontier < vstart && frontier != evl)) xlate_bad[5] = 1'b1;
        if (stale && !(u_track.record_r[t].memory && frontier == vstart && vstart < evl)) begin
          xlate_bad[20] = 1'b1;
        end
        if (dut.u_xlate_track.settled_r[t] && !dut.u_xlate_track.fault_valid_r[t])
          xlate_bad[21] = 1'b1;
`ifdef LEMMA_FAULT
        for (int j = 0; j < MAX_ELEMS; j++) begin
          if (((dut.decided[t] && dut.decided_kind[t] != ANS_INTR) || dut.u_xlate_track.settled_r[t])
              && range[j]
              && j < int'(dut.u_xlate_track.fault_elem_r[t]) && !bits[j]) begin
            xlate_bad[26] = 1'b1;
          end
        end
`endif
        if (dut.u_xlate_track.fault_valid_r[t] && !u_track.record_r[t].memory) xlate_bad[22] = 1'b1;
        if (u_track.record_r[t].memory ? dut.u_xlate_track.cleared_r[t]
            && (stale || (range & ~bits) != '0) : !dut.u_xlate_track.cleared_r[t]) begin
          xlate_bad[6] = 1'b1;
        end

`ifdef LEMMA_FAULT
        // Fault record
        if (dut.u_xlate_track.fault_valid_r[t]
            && !(u_track.record_r[t].reported[dut.u_xlate_track.fault_elem_r[t]]
            && !u_track.record_r[t].cleared[dut.u_xlate_track.fault_elem_r[t]]
            && range[dut.u_xlate_track.fault_elem_r[t]])) begin
          xlate_bad[7] = 1'b1;
        end

        // Stop point
        if (dut.decided[t] && dut.decided_kind[t] != ANS_INTR && !(dut.u_xlate_track.fault_valid_r[t]
            && dut.stop[t] == VL_W'(dut.u_xlate_track.fault_elem_r[t]))) begin
          xlate_bad[8] = 1'b1;
        end
`endif
        if (dut.decided[t] ? !((dut.stop[t] >= vstart || dut.decided_kind[t] == ANS_INTR)
            && dut.stop[t] < evl) : dut.stop[t] != evl) begin
          xlate_bad[9] = 1'b1;
        end
        if (dut.u_xlate_track.fault_valid_r[t] && !range[dut.u_xlate_track.fault_elem_r[t]]) begin
          xlate_bad[27] = 1'b1;
        end
        if (dut.decided[t] && dut.decided_kind[t] != ANS_INTR && !u_track.record_r[t].memory) begin
          xlate_bad[29] = 1'b1;
        end
        if (dut.decided[t] && !dut.u_fault_horizon.answered_r[t]) xlate_bad[31] = 1'b1;
`ifdef LEMMA_FAULT
        if (dut.u_fault_horizon.answered_r[t] && !dut.u_xlate_track.cleared_r[t] && !dut.decided[t]) begin
          xlate_bad[37] = 1'b1;
        end
`endif
        if (dut.decided[t] && dut.decided_kind[t] == ANS_INTR && dut.entry[t].op_class == FU_STORE
            && dut.u_write_grant.release_limit_r[t] != dut.stop[t]) begin
          xlate_bad[36] = 1'b1;
        end
        if (!u_track.record_r[t].memory && frontier != ((vstart < evl) ? vstart : evl)) begin
          xlate_bad[30] = 1'b1;
        end
        if (dut.decided[t] && !u_track.record_r[t].stop_seen
            && !(o_ans_event_valid && o_ans_event.tag == vcu_tag_t'(t))) begin
          xlate_bad[28] = 1'b1;
        end
        if (u_track.record_r[t].stop_seen
            && !(dut.decided[t] && u_track.record_r[t].stop == dut.stop[t])) begin
          xlate_bad[10] = 1'b1;
        end

        // Release limit
        if (u_track.record_r[t].released > frontier) xlate_bad[11] = 1'b1;
        if (u_track.record_r[t].released > dut.u_write_grant.release_limit_r[t]
            || dut.u_write_grant.released_r[t]
            != (dut.u_write_grant.release_limit_r[t] > VL_W'(u_track.record_r[t].vstart))
            || (!dut.u_write_grant.released_r[t]
            && dut.u_write_grant.release_limit_r[t] != VL_W'(u_track.record_r[t].vstart))
            || (!(u_track.record_r[t].memory && !u_track.record_r[t].load)
            && (dut.u_write_grant.released_r[t] || u_track.record_r[t].released != '0))) begin
          xlate_bad[32] = 1'b1;
        end

        // The frontier catches up with the bitmap once no report is on its way
        begin
          logic [VL_W-1:0] lowest;
          logic pending;
          lowest = evl;
          for (int j = MAX_ELEMS - 1; j >= 0; j--) begin
            if (range[j] && !bits[j]) lowest = VL_W'(j);
          end
          pending = stale;
          for (int p = 0; p < XLATE_PORTS; p++) begin
            if ((dut.u_xlate_track.rep_valid_r[p] && dut.u_xlate_track.rep_tag_r[p] == vcu_tag_t'(t))
                || (dut.u_xlate_track.upd_valid_r[p]
                && dut.u_xlate_track.upd_tag_r[p] == vcu_tag_t'(t))) begin
              pending = 1'b1;
            end
          end
          if (u_track.record_r[t].memory && vstart < evl && !pending && frontier != lowest) begin
            xlate_bad[33] = 1'b1;
          end
`ifdef LEMMA_FAULT
          if (u_track.record_r[t].memory && vstart < evl && !pending) begin
            logic below_fault;
            below_fault = 1'b1;
            for (int j = 0; j < MAX_ELEMS; j++) begin
              if (range[j] && j < int'(dut.u_xlate_track.fault_elem_r[t]) && !bits[j]) begin
                below_fault = 1'b0;
              end
            end
            if (dut.u_xlate_track.cleared_r[t]
                != ((range & ~bits) == '0 && !dut.u_xlate_track.fault_valid_r[t])) begin
              xlate_bad[34] = 1'b1;
            end
            if (dut.u_xlate_track.settled_r[t]
                != (dut.u_xlate_track.fault_valid_r[t] && below_fault)) begin
              xlate_bad[35] = 1'b1;
            end
          end
`endif
        end
      end
    end

    // Registered reports and the registered release and event
    for (int p = 0; p < XLATE_PORTS; p++) begin
      logic [TAG_BITS-1:0] t;
      logic [TAG_BITS-1:0] u;
      u = dut.u_xlate_track.upd_tag_r[p][TAG_BITS-1:0];
      if (dut.u_xlate_track.upd_valid_r[p] && dut.valid[u] && !(u_track.record_r[u].memory
          && !(dut.u_xlate_track.init_r && dut.u_xlate_track.init_tag_r == vcu_tag_t'(u)))) begin
        xlate_bad[24] = 1'b1;
      end
      t = dut.u_xlate_track.rep_tag_r[p][TAG_BITS-1:0];
      if (dut.u_xlate_track.rep_valid_r[p] && dut.valid[t] && !(u_track.record_r[t].memory
          && !(dut.u_xlate_track.init_r && dut.u_xlate_track.init_tag_r == vcu_tag_t'(t)))) begin
        xlate_bad[23] = 1'b1;
      end
      if (dut.u_xlate_track.rep_valid_r[p] && dut.valid[t] && u_track.record_r[t].memory) begin
        for (int j = 0; j < MAX_ELEMS; j++) begin
          if (VL_W'(j) >= VL_W'(dut.u_xlate_track.rep_lo_r[p])
              && VL_W'(j) <= VL_W'(dut.u_xlate_track.rep_fault_r[p] ? dut.u_xlate_track.rep_lo_r[p]
                                   : dut.u_xlate_track.rep_hi_r[p])) begin
            if (!u_track.record_r[t].reported[j]) xlate_bad[12] = 1'b1;
            if (!dut.u_xlate_track.rep_fault_r[p] && !u_track.record_r[t].cleared[j])
              xlate_bad[13] = 1'b1;
`ifdef LEMMA_FAULT
            if (dut.u_xlate_track.rep_fault_r[p] && u_track.record_r[t].cleared[j])
              xlate_bad[14] = 1'b1;
`endif
          end
        end
        if (VL_W'(dut.u_xlate_track.rep_lo_r[p]) < VL_W'(u_track.record_r[t].vstart)
            || VL_W'(dut.u_xlate_track.rep_lo_r[p]) >= u_track.record_r[t].evl) begin
          xlate_bad[15] = 1'b1;
        end
      end
    end
    if (o_rel_valid && !(dut.valid[o_rel.tag[TAG_BITS-1:0]]
        && o_rel.limit <= dut.u_xlate_track.frontier_r[o_rel.tag[TAG_BITS-1:0]])) begin
      xlate_bad[16] = 1'b1;
    end
    if (o_ans_event_valid && !(dut.valid[o_ans_event.tag[TAG_BITS-1:0]]
        && dut.decided[o_ans_event.tag[TAG_BITS-1:0]]
        && ((o_ans_event.kind == ANS_TRIM) ? o_ans_event.vl : VL_W'(o_ans_event.vstart))
        == dut.stop[o_ans_event.tag[TAG_BITS-1:0]])) begin
      xlate_bad[17] = 1'b1;
    end
  end

  assign xlate_ok = xlate_bad == '0;

  if (ASSUME_LEMMAS) begin : g_xlate_assumed
    l_xlate :
    assume property (@(posedge i_clk) !i_rst_n || xlate_ok);
  end else begin : g_xlate_proved
    l_xlate :
    assert property (@(posedge i_clk) !i_rst_n || xlate_ok);
  end
`endif

  // Lemmas of the completed groups and their flags
  // Each valid entry's completed bitmap, flag bank and granted groups match the shadow record.
`ifdef LEMMA_FLAGS
  logic flags_ok;
  logic [7:0] flags_bad;

  always_comb begin
    flags_bad = '0;
    for (int t = 0; t < NUM_ENTRIES; t++) begin
      logic [MAX_GROUPS-1:0] mask;
      mask = dut.entry[t].group_mask[MAX_GROUPS-1:0];
      if ((u_track.record_r[t].completed & ~u_track.record_r[t].granted) != '0) flags_bad[0] = 1'b1;
      for (int g = 0; g < MAX_GROUPS; g++) begin
        if (!u_track.record_r[t].completed[g] && u_track.record_r[t].flags[g] != '0) begin
          flags_bad[1] = 1'b1;
        end
      end
      if (dut.valid[t]) begin
        if (dut.entry[t].nf_m1 != u_track.record_r[t].nf_m1
            || dut.entry[t].eew != u_track.record_r[t].eew) begin
          flags_bad[2] = 1'b1;
        end
        if (dut.done_groups[t] != (~mask | u_track.record_r[t].completed)) flags_bad[3] = 1'b1;
        if ((u_track.record_r[t].granted & ~mask) != '0) flags_bad[4] = 1'b1;
        for (int nf = 1; nf <= 2 ** FIELD_W; nf++) begin
          for (int g = 0; g < MAX_GROUPS; g++) begin
            if (dut.entry[t].nf_m1 == FIELD_W'(nf - 1)
                && mask[g] != dut.entry[t].elem_group_mask[g/nf]) begin
              flags_bad[7] = 1'b1;
            end
          end
        end
        if (dut.u_write_grant.o_granted_groups[t] != u_track.record_r[t].granted)
          flags_bad[5] = 1'b1;
        for (int g = 0; g < MAX_GROUPS; g++) begin
          if (dut.u_flag_merge.bank[t][g] != u_track.record_r[t].flags[g]) flags_bad[6] = 1'b1;
        end
      end
    end
  end

  assign flags_ok = flags_bad == '0;

  if (ASSUME_LEMMAS) begin : g_flags_assumed
    l_flags :
    assume property (@(posedge i_clk) !i_rst_n || flags_ok);
  end else begin : g_flags_proved
    l_flags :
    assert property (@(posedge i_clk) !i_rst_n || flags_ok);
  end
`endif

  // Lemmas of resolution
  // Resolved entries form a prefix in age order, and a kept horizon has resolved every entry
  // at or older than it.
`ifdef LEMMA_RESOLVE
  logic resolve_ok;

  always_comb begin
    logic seen_open;
    resolve_ok = !(dut.u_op_table.horizon_valid_r
        && !(horizon_valid && dut.u_op_table.horizon_r == horizon));
    seen_open = 1'b0;
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      logic [TAG_BITS-1:0] e;
      e = dut.head[TAG_BITS-1:0] + TAG_BITS'(k);
      if (dut.valid[e] && !(dut.reserved_valid && dut.reserved_tag[TAG_BITS-1:0] == e)) begin
        if (dut.resolved[e] && seen_open) resolve_ok = 1'b0;
        if (!dut.resolved[e]) seen_open = 1'b1;
        if (dut.u_op_table.horizon_valid_r && !stag_older(
                horizon, dut.entry[e].stag
            ) && !dut.resolved[e]) begin
          resolve_ok = 1'b0;
        end
      end
    end
  end

  if (ASSUME_LEMMAS) begin : g_resolve_assumed
    l_resolve :
    assume property (@(posedge i_clk) !i_rst_n || resolve_ok);
  end else begin : g_resolve_proved
    l_resolve :
    assert property (@(posedge i_clk) !i_rst_n || resolve_ok);
  end
`endif

  // Properties
`ifdef CHECK_ORDER
  // Check that the simulation's span rule admits every window of the proofs
  l_span :
  assert property (@(posedge i_clk) !i_rst_n || stags_in_span);
  p_retire_in_order :
  assert property (@(posedge i_clk) !i_rst_n || retire_in_order);
  p_kill_in_order :
  assert property (@(posedge i_clk) !i_rst_n || kill_in_order);
  p_room :
  assert property (@(posedge i_clk) !i_rst_n || room);
`endif
`ifdef CHECK_RELEASE
  p_release_below_stop :
  assert property (@(posedge i_clk) !i_rst_n || release_below_stop);
`endif
`ifdef CHECK_GRANT
  p_grant_behind_memory :
  assert property (@(posedge i_clk) !i_rst_n || grant_behind_memory);
`endif
`ifdef CHECK_FLAGS
  p_flags_match :
  assert property (@(posedge i_clk) !i_rst_n || flags_match);
`endif
`ifdef CHECK_DRAIN
  p_drain_window :
  assert property (@(posedge i_clk) !i_rst_n || drain_window);
`endif
`ifdef CHECK_IDLE
  p_idle_progress :
  assert property (@(posedge i_clk) !i_rst_n || idle_progress);
`endif

  // Reachability of the proved cases
`ifdef COVER
  logic [$clog2(NUM_ENTRIES+1)-1:0] kill_size;

  always_comb begin
    kill_size = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      kill_size = kill_size + ($clog2(NUM_ENTRIES + 1))'(o_kill_mask[e]);
    end
  end

  c_retire :
  cover property (@(posedge i_clk) i_rst_n && o_ret_valid);
  c_retire_refilled :
  cover property (@(posedge i_clk) i_rst_n && o_ret_valid
      && u_track.prev_valid_r && u_track.prev_tag_r == o_ret.tag);
  c_kill_two :
  cover property (@(posedge i_clk) i_rst_n && o_kill_valid && kill_size >= 2);
  c_reserved :
  cover property (@(posedge i_clk) i_rst_n && dut.reserved_valid);
  c_trap :
  cover property (@(posedge i_clk) i_rst_n && o_ans_event_valid && o_ans_event.kind == ANS_TRAP);
  c_trapped_store_released :
  cover property (@(posedge i_clk) i_rst_n && o_rel_valid
      && o_rel.limit != '0 && dut.decided[o_rel.tag[TAG_BITS-1:0]]);
  c_load_grant :
  cover property (@(posedge i_clk) i_rst_n && o_wr_grant[FU_LOAD]);
  c_trapped_flags :
  cover property (@(posedge i_clk) i_rst_n && o_ret_valid
      && o_ret.outcome == RET_TRAPPED && o_ret.fflags != '0);
  c_drained :
  cover property (@(posedge i_clk) i_rst_n && u_track.idle_r != '0 && dut.valid != '0);
`endif

endmodule
