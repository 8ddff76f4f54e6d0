// Memory address unit translation reports

module avc_mau_report
  import avc_pkg::*;
  import avc_mau_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Queue view from the access unit
    input logic       [PIECE_DEPTH-1:0] i_entry_valid,
    input piece_t                       i_entry_piece[PIECE_DEPTH],
    input lookup_id_t                   i_entry_slot [PIECE_DEPTH],
    input piece_idx_t                   i_head,
    input logic                         i_push,
    input piece_idx_t                   i_push_index,
    input logic                         i_pop,

    input slot_state_t i_slot[NUM_LOOKUPS],

    // Records
    input mau_record_t                   i_rec         [NUM_RECORDS],
    input rec_state_t                    i_rec_state   [NUM_RECORDS],
    input logic        [NUM_RECORDS-1:0] i_rec_kill_now,
    input logic        [NUM_RECORDS-1:0] i_rec_stop_now,

    output logic [PIECE_DEPTH-1:0] o_report_owed,

    // Reports to the VCU
    output logic   [XLATE_PORTS-1:0] o_xlate_valid,
    output xlate_t [XLATE_PORTS-1:0] o_xlate
);

  typedef enum logic [1:0] {
    KIND_NONE  = 2'd0,
    KIND_CLEAR = 2'd1,
    KIND_FAULT = 2'd2,
    KIND_SPLIT = 2'd3
  } kind_e;

  // What a later piece needs to know of an earlier one
  typedef struct packed {
    logic known;
    logic faulting;
    logic chain;
  } link_t;

  // Find the lowest set bit
  function automatic logic [PIECE_DEPTH-1:0] lowest(logic [PIECE_DEPTH-1:0] bits);
    return bits & (~bits + PIECE_DEPTH'(1));
  endfunction

  // Find the oldest set bit, where entries from the head up are older than those below it
  function automatic logic [PIECE_DEPTH-1:0] oldest(logic [PIECE_DEPTH-1:0] bits,
                                                    logic [PIECE_DEPTH-1:0] upper);
    logic [PIECE_DEPTH-1:0] late;
    late = bits & upper;
    return (late != '0) ? lowest(late) : lowest(bits);
  endfunction

  // Rotate a one-hot entry mask up by one
  function automatic logic [PIECE_DEPTH-1:0] next_entry(logic [PIECE_DEPTH-1:0] onehot);
    return {onehot[PIECE_DEPTH-2:0], onehot[PIECE_DEPTH-1]};
  endfunction

  logic [PIECE_DEPTH-1:0] owed_r;
  logic last_faulting_r;
  logic last_chain_r;
  logic before_last_faulting_r;

  // Resolve each piece against its slot and record
  link_t link[PIECE_DEPTH];
  logic [PIECE_DEPTH-1:0] cut;
  logic [PIECE_DEPTH-1:0] access_fault;

  always_comb begin
    for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
      lookup_id_t slot;
      rec_idx_t   rec;
      slot = i_entry_slot[entry];
      rec = i_entry_piece[entry].rec;
      link[entry].known = !i_entry_piece[entry].lookup || i_slot[slot].done;
      link[entry].faulting = i_entry_piece[entry].misaligned
          || (i_entry_piece[entry].lookup && i_slot[slot].done && i_slot[slot].fault);
      link[entry].chain = i_entry_piece[entry].chain;
      access_fault[entry] = i_slot[slot].access;
      cut[entry] = i_rec_state[rec].dead || i_rec_state[rec].retired
          || i_rec_state[rec].report_cut || i_rec_state[rec].stop_valid || i_rec_kill_now[rec]
          || i_rec_stop_now[rec];
    end
  end

  // Look back along a chained element
  // A piece that continues an element waits until its earlier pieces are known, and reports
  // nothing when one of them faulted, because that piece's fault is at or below the element.
  // Popped pieces are known, and the last two popped stand in for entries that have left.
  logic [PIECE_DEPTH-1:0] is_head;
  logic [PIECE_DEPTH-1:0] ready;
  logic [PIECE_DEPTH-1:0] prior_fault;

  always_comb begin
    for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
      is_head[entry] = i_head == piece_idx_t'(entry);
    end
    for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
      piece_idx_t previous;
      piece_idx_t earlier;
      link_t one_back;
      logic two_back_known;
      logic two_back_faulting;
      previous = piece_idx_t'(entry) - piece_idx_t'(1);
      earlier  = piece_idx_t'(entry) - piece_idx_t'(2);
      if (is_head[entry]) begin
        one_back = '{known: 1'b1, faulting: last_faulting_r, chain: last_chain_r};
      end else begin
        one_back = link[previous];
      end
      if (is_head[entry]) begin
        two_back_known = 1'b1;
        two_back_faulting = before_last_faulting_r;
      end else if (is_head[previous]) begin
        two_back_known = 1'b1;
        two_back_faulting = last_faulting_r;
      end else begin
        two_back_known = link[earlier].known;
        two_back_faulting = link[earlier].faulting;
      end
      ready[entry] = owed_r[entry] && link[entry].known
          && (!link[entry].chain || (one_back.known && (!one_back.chain || two_back_known)));
      prior_fault[entry] = link[entry].chain
          && (one_back.faulting || (one_back.chain && two_back_faulting));
    end
  end

  // Classify the reports of each piece
  // A faulting piece also clears its masked-off elements below the fault.
  kind_e kind[PIECE_DEPTH];
  logic [ELEM_W-1:0] clear_hi[PIECE_DEPTH];

  always_comb begin
    for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
      logic [ELEM_W-1:0] fault_elem;
      logic prefix;
      fault_elem = i_entry_piece[entry].fault_elem;
      prefix = i_entry_piece[entry].completes && (fault_elem > i_entry_piece[entry].elem_lo);
      clear_hi[entry] = i_entry_piece[entry].elem_hi;
      if (link[entry].faulting && (fault_elem <= i_entry_piece[entry].elem_hi)) begin
        clear_hi[entry] = fault_elem - ELEM_W'(1);
      end
      if (prior_fault[entry]) begin
        kind[entry] = KIND_NONE;
      end else if (link[entry].faulting) begin
        kind[entry] = prefix ? KIND_SPLIT : KIND_FAULT;
      end else begin
        kind[entry] = i_entry_piece[entry].completes ? KIND_CLEAR : KIND_NONE;
      end
    end
  end

  // Pair adjacent clears of one record
  // Two neighbouring pieces of a record that both complete elements hold consecutive ranges,
  // because the walk completes elements in order.
  logic [PIECE_DEPTH-1:0] clear_ready;
  logic [PIECE_DEPTH-1:0] split_ready;
  logic [PIECE_DEPTH-1:0] silent;
  logic [PIECE_DEPTH-1:0] mergeable;

  always_comb begin
    for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
      clear_ready[entry] = ready[entry] && !cut[entry] && (kind[entry] == KIND_CLEAR);
      split_ready[entry] = ready[entry] && !cut[entry] && (kind[entry] == KIND_SPLIT);
      silent[entry] = ready[entry] && (kind[entry] == KIND_NONE);
    end
    for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
      piece_idx_t following;
      following = piece_idx_t'(entry) + piece_idx_t'(1);
      mergeable[entry] = clear_ready[entry] && clear_ready[following] && !is_head[following]
          && (i_entry_piece[entry].rec == i_entry_piece[following].rec);
    end
  end

  // Pick the two oldest reports
  // The first pick may be a split piece, which takes both ports. The second pick skips split
  // pieces and the partner merged into the first.
  logic [PIECE_DEPTH-1:0] from_head;
  logic [PIECE_DEPTH-1:0] reportable;
  logic [PIECE_DEPTH-1:0] first;
  logic [PIECE_DEPTH-1:0] first_partner;
  logic [PIECE_DEPTH-1:0] second;
  logic [PIECE_DEPTH-1:0] second_partner;
  logic first_split;

  always_comb begin
    for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
      from_head[entry]  = piece_idx_t'(entry) >= i_head;
      reportable[entry] = ready[entry] && !cut[entry] && (kind[entry] != KIND_NONE);
    end
    first = oldest(reportable, from_head);
    first_split = (first & split_ready) != '0;
    first_partner = next_entry(first & mergeable);
    second = first_split ? '0 :
        oldest(reportable & ~first & ~first_partner & ~split_ready, from_head);
    second_partner = next_entry(second & mergeable) & ~first;
  end

  // Read the picked pieces
  function automatic xlate_t form_report(logic [PIECE_DEPTH-1:0] pick,
                                         logic [PIECE_DEPTH-1:0] partner, logic fault_half);
    piece_t piece;
    piece_t partner_piece;
    logic [1:0] pick_kind;
    logic [ELEM_W-1:0] pick_clear_hi;
    logic pick_access;
    xlate_t report;
    piece = '0;
    partner_piece = '0;
    pick_kind = '0;
    pick_clear_hi = '0;
    pick_access = 1'b0;
    for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
      if (pick[entry]) begin
        piece = piece | i_entry_piece[entry];
        pick_kind = pick_kind | kind[entry];
        pick_clear_hi = pick_clear_hi | clear_hi[entry];
        pick_access = pick_access | access_fault[entry];
      end
      if (partner[entry]) partner_piece = partner_piece | i_entry_piece[entry];
    end
    report = '0;
    report.tag = i_rec[piece.rec].tag;
    if ((pick_kind == KIND_FAULT) || ((pick_kind == KIND_SPLIT) && fault_half)) begin
      report.fault = 1'b1;
      report.lo = piece.fault_elem;
      report.hi = piece.fault_elem;
      report.cause = piece.misaligned ? misaligned_cause(piece.store) :
          fault_cause(piece.store, pick_access);
      report.tval = TVAL_W'(piece.fault_vaddr);
    end else begin
      report.lo = piece.elem_lo;
      report.hi = (partner != '0) ? partner_piece.elem_hi : pick_clear_hi;
    end
    return report;
  endfunction

  // Find the record of a pick
  function automatic rec_idx_t pick_record(logic [PIECE_DEPTH-1:0] pick);
    pick_record = '0;
    for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
      if (pick[entry]) pick_record = pick_record | i_entry_piece[entry].rec;
    end
  endfunction

  logic [XLATE_PORTS-1:0] pick_valid;
  xlate_t [XLATE_PORTS-1:0] pick_report;
  rec_idx_t pick_rec[XLATE_PORTS];

  always_comb begin
    pick_valid[0] = first != '0;
    pick_report[0] = form_report(first, first_partner, 1'b0);
    pick_rec[0] = pick_record(first);
    pick_valid[1] = first_split || (second != '0);
    pick_report[1] = first_split ? form_report(first, '0, 1'b1) :
        form_report(second, second_partner, 1'b0);
    pick_rec[1] = first_split ? pick_rec[0] : pick_record(second);
  end

  // Register the reports
  logic [XLATE_PORTS-1:0] report_valid_r;
  xlate_t [XLATE_PORTS-1:0] report_r;
  rec_idx_t report_rec_r[XLATE_PORTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_valid_r <= '0;
    end else begin
      report_valid_r <= pick_valid;
    end
  end

  logic report_clk;

  // The two top cause bits are always zero and the third always equals the fault bit, so
  // three bits a port hold no flop of their own.
  avc_clock_gate #(
      .FLOPS(XLATE_PORTS * ($bits(xlate_t) - 3 + REC_W))
  ) u_report_gate (
      .i_clk    (i_clk),
      .i_enable (|pick_valid),
      .i_test_en(i_test_en),
      .o_gclk   (report_clk)
  );

  always_ff @(posedge report_clk) begin
    report_r <= pick_report;
    report_rec_r <= pick_rec;
  end

  // Gate the reports with this cycle's notices
  // A report registered before a kill or stop of its record is dropped rather than sent late.
  // Nothing is sent for a retired record either, because its tag may already name a new entry.
  always_comb begin
    for (int port = 0; port < XLATE_PORTS; port++) begin
      rec_idx_t rec;
      rec = report_rec_r[port];
      o_xlate_valid[port] = report_valid_r[port] && !i_rec_kill_now[rec] && !i_rec_stop_now[rec]
          && !i_rec_state[rec].dead && !i_rec_state[rec].retired && !i_rec_state[rec].report_cut
          && !i_rec_state[rec].stop_valid;
    end
  end

  assign o_xlate = report_r;

  // Settle the owed reports
  logic [PIECE_DEPTH-1:0] settled;

  assign settled = first | first_partner | second | second_partner | silent
      | (owed_r & cut & i_entry_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
        if (i_push && (i_push_index == piece_idx_t'(entry))) begin
          owed_r[entry] <= 1'b1;
        end else if (settled[entry]) begin
          owed_r[entry] <= 1'b0;
        end
      end
    end
  end

  assign o_report_owed = owed_r;

  // Remember the last two popped pieces
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_faulting_r <= 1'b0;
      last_chain_r <= 1'b0;
      before_last_faulting_r <= 1'b0;
    end else if (i_pop) begin
      last_faulting_r <= link[i_head].faulting;
      last_chain_r <= link[i_head].chain;
      before_last_faulting_r <= last_faulting_r;
    end
  end

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Report valid bits, owed bits and the two popped pieces
  localparam int UNGATED_FLOPS = XLATE_PORTS + PIECE_DEPTH + 3;

  // The top reads both counts by hierarchical reference.
  // verilator lint_off UNUSEDSIGNAL
  int unsigned total_flops;
  int unsigned enabled_flops;
  // verilator lint_on UNUSEDSIGNAL

  assign total_flops   = UNGATED_FLOPS + u_report_gate.total_flops;
  assign enabled_flops = UNGATED_FLOPS + u_report_gate.enabled_flops;
`endif

  // Assertions
`ifndef SYNTHESIS
  for (genvar port = 0; port < XLATE_PORTS; port++) begin : g_port_assert
    a_report_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_xlate_valid[port] && !o_xlate[port].fault |-> o_xlate[port].lo <= o_xlate[port].hi);

    a_report_live_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_xlate_valid[port] |-> i_rec_state[report_rec_r[port]].valid
        && (i_rec[report_rec_r[port]].tag == o_xlate[port].tag));

    a_report_inside_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_xlate_valid[port] |-> VL_W'(o_xlate[port].lo) >= VL_W'(i_rec[report_rec_r[port]].vstart)
        && VL_W'(o_xlate[port].lo) < i_rec[report_rec_r[port]].evl
        && (o_xlate[port].fault || VL_W'(o_xlate[port].hi) < i_rec[report_rec_r[port]].evl));
  end

  for (genvar entry = 0; entry < PIECE_DEPTH; entry++) begin : g_entry_assert
    a_push_once_before_pop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_push && (i_push_index == piece_idx_t'(entry)) |-> !owed_r[entry] && !i_entry_valid[entry]);

    a_owed_only_in_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r[entry] |-> i_entry_valid[entry]);

    a_fault_above_completed_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        owed_r[entry] && link[entry].faulting && i_entry_piece[entry].completes
        |-> i_entry_piece[entry].fault_elem >= i_entry_piece[entry].elem_lo);

    a_merge_consecutive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        mergeable[entry] |-> i_entry_piece[entry].elem_hi + ELEM_W'(1)
        == i_entry_piece[piece_idx_t'(entry+1)].elem_lo);

    a_chain_within_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        owed_r[entry] && i_entry_piece[entry].chain && !is_head[entry]
        |-> i_entry_piece[(entry+PIECE_DEPTH-1)%PIECE_DEPTH].rec == i_entry_piece[entry].rec);
  end

  a_pop_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !owed_r[i_head]);

  a_picks_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      first | first_partner | second | second_partner
  ) == $countones(
      first
  ) + $countones(
      first_partner
  ) + $countones(
      second
  ) + $countones(
      second_partner
  ));

  a_partners_of_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (first_partner == '0 || pick_record(
      first_partner
  ) == pick_rec[0]) && (second_partner == '0 || pick_record(
      second_partner
  ) == pick_record(
      second
  )));

  a_ports_distinct_reports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xlate_valid[0] && o_xlate_valid[1] && (o_xlate[0].tag == o_xlate[1].tag)
      && !o_xlate[0].fault && !o_xlate[1].fault
      |-> (o_xlate[0].hi < o_xlate[1].lo) || (o_xlate[1].hi < o_xlate[0].lo));

`endif

endmodule
