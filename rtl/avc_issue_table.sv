// Lane issue entry table

module avc_issue_table
  import avc_pkg::*;
  import avc_issue_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input logic         i_alloc_valid,
    input vcu_tag_t     i_alloc_tag,
    input issue_shape_t i_alloc_shape,
    input group_end_t   i_alloc_end,

    input logic                          i_kill_valid,
    input logic        [NUM_ENTRIES-1:0] i_kill_mask,
    // Only the tags, kinds and stop elements of the notices are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          i_ans_event_valid,
    input answer_t                       i_ans_event,
    input logic                          i_irq_accept_valid,
    input irq_accept_t                   i_irq_accept,
    input logic                          i_ret_valid,
    input retire_t                       i_ret,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic     [NUM_FUS-1:0] i_form_valid,
    input vcu_tag_t               i_form_tag  [NUM_FUS],
    input logic     [NUM_FUS-1:0] i_take_valid,
    input vcu_tag_t               i_take_tag  [NUM_FUS],

    output logic         [NUM_ENTRIES-1:0] o_entry_valid,
    output issue_shape_t                   o_entry_shape [NUM_ENTRIES],
    output logic         [NUM_ENTRIES-1:0] o_entry_older [NUM_ENTRIES],
    output step_pos_t                      o_entry_form  [NUM_ENTRIES],
    output step_pos_t                      o_entry_accept[NUM_ENTRIES],
    output group_end_t                     o_entry_end   [NUM_ENTRIES],
    output logic         [NUM_ENTRIES-1:0] o_entry_cut,
    output logic         [NUM_ENTRIES-1:0] o_entry_free,
    output stop_t                          o_entry_stop  [NUM_ENTRIES],
    output logic                           o_drain_open,

    output logic [ISSUE_ERR_W-1:0] o_error
);

  localparam int SHAPE_BITS = $bits(issue_shape_t);
  localparam int PROGRESS_BITS = 2 * $bits(step_pos_t) + GROUP_END_W;
  localparam int DRAIN_W = $clog2(KILL_DRAIN);

  logic [NUM_ENTRIES-1:0] valid_r;

  // Match the notices to the entries
  // The retire record is matched by scalar tag, so in a replacement cycle it frees only the old
  // entry. A kill in that cycle names the instruction in the dispatch stage, not the old entry.
  logic [NUM_ENTRIES-1:0] alloc_onehot;
  logic [NUM_ENTRIES-1:0] kill_hit;
  logic [NUM_ENTRIES-1:0] ret_hit;
  logic [NUM_ENTRIES-1:0] replace_hit;
  logic [NUM_ENTRIES-1:0] stop_hit;
  logic [NUM_ENTRIES-1:0] form_hit;
  logic [NUM_ENTRIES-1:0] take_hit;
  logic [NUM_ENTRIES-1:0] stays_valid;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      alloc_onehot[e] = i_alloc_valid && i_alloc_tag == vcu_tag_t'(e);
      ret_hit[e] = i_ret_valid && valid_r[e] && i_ret.tag == vcu_tag_t'(e)
          && o_entry_shape[e].stag == i_ret.stag;
      kill_hit[e] = i_kill_valid && i_kill_mask[e] && valid_r[e] && !ret_hit[e];
      replace_hit[e] = alloc_onehot[e] && valid_r[e] && !ret_hit[e] && !kill_hit[e];
      o_entry_stop[e] = notice_stop(i_ans_event_valid, i_ans_event, i_irq_accept_valid,
                                    i_irq_accept, vcu_tag_t'(e));
      stop_hit[e] = (o_entry_stop[e].ans_valid || o_entry_stop[e].irq_valid) && valid_r[e];
      form_hit[e] = 1'b0;
      take_hit[e] = 1'b0;
      for (int f = 0; f < NUM_FUS; f++) begin
        form_hit[e] = form_hit[e] || (i_form_valid[f] && i_form_tag[f] == vcu_tag_t'(e));
        take_hit[e] = take_hit[e] || (i_take_valid[f] && i_take_tag[f] == vcu_tag_t'(e));
      end
    end
  end

  assign o_entry_cut  = kill_hit | ret_hit | replace_hit;
  assign o_entry_free = ret_hit;
  assign stays_valid  = valid_r & ~o_entry_cut;

  // Track the valid entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= stays_valid | alloc_onehot;
    end
  end

  assign o_entry_valid = valid_r;

  // Store the shapes
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_shape
    logic shape_gclk;
    issue_shape_t shape_r;

    avc_clock_gate #(
        .FLOPS(SHAPE_BITS)
    ) u_shape_gate (
        .i_clk    (i_clk),
        .i_enable (alloc_onehot[e]),
        .i_test_en(i_test_en),
        .o_gclk   (shape_gclk)
    );

    always_ff @(posedge shape_gclk) begin
      shape_r <= i_alloc_shape;
    end

    assign o_entry_shape[e] = shape_r;
  end

  // Keep the dispatch order
  // A new entry's row holds every entry that stays valid past this cycle, and its column is
  // cleared in every other row, so a stale bit of an entry that left never reads as older once
  // the tag is used again. Rows of entries that left are masked at the output.
  logic [NUM_ENTRIES-1:0] older_r[NUM_ENTRIES];
  logic older_gclk;

  avc_clock_gate #(
      .FLOPS(NUM_ENTRIES * NUM_ENTRIES)
  ) u_older_gate (
      .i_clk    (i_clk),
      .i_enable (i_alloc_valid),
      .i_test_en(i_test_en),
      .o_gclk   (older_gclk)
  );

  always_ff @(posedge older_gclk) begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (alloc_onehot[e]) begin
        older_r[e] <= stays_valid & ~alloc_onehot;
      end else begin
        older_r[e] <= older_r[e] & ~alloc_onehot;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      o_entry_older[e] = valid_r[e] ? older_r[e] & valid_r : '0;
    end
  end

  // Advance the step positions and lower the end group
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_progress
    logic progress_gclk;
    step_pos_t form_r;
    step_pos_t accept_r;
    group_end_t end_r;
    group_end_t ans_end;
    group_end_t irq_end;
    group_end_t stop_end;

    // Lower the end for each notice on its own and keep the lower one, which is the end of the
    // lower stop, so the compare of the two stop elements stays off the path.
    assign ans_end = o_entry_stop[e].ans_valid ? stop_end_group(
        o_entry_shape[e], end_r, o_entry_stop[e].ans_elem
    ) : end_r;
    assign irq_end = o_entry_stop[e].irq_valid ? stop_end_group(
        o_entry_shape[e], end_r, o_entry_stop[e].irq_elem
    ) : end_r;
    assign stop_end = (irq_end < ans_end) ? irq_end : ans_end;

    avc_clock_gate #(
        .FLOPS(PROGRESS_BITS)
    ) u_progress_gate (
        .i_clk    (i_clk),
        .i_enable (alloc_onehot[e] || form_hit[e] || take_hit[e] || stop_hit[e] || !i_rst_n),
        .i_test_en(i_test_en),
        .o_gclk   (progress_gclk)
    );

    always_ff @(posedge progress_gclk) begin
      if (!i_rst_n) begin
        form_r   <= '0;
        accept_r <= '0;
        end_r    <= '0;
      end else if (alloc_onehot[e]) begin
        form_r   <= '{group: group_end_t'(i_alloc_shape.first_group), field: '0};
        accept_r <= '{group: group_end_t'(i_alloc_shape.first_group), field: '0};
        end_r    <= i_alloc_end;
      end else begin
        if (form_hit[e]) form_r <= step_next(form_r, o_entry_shape[e].nf_m1);
        if (take_hit[e]) accept_r <= step_next(accept_r, o_entry_shape[e].nf_m1);
        if (stop_hit[e]) end_r <= stop_end;
      end
    end

    assign o_entry_form[e]   = form_r;
    assign o_entry_accept[e] = accept_r;
    assign o_entry_end[e]    = end_r;
  end

  // Time the drain window
  logic [DRAIN_W-1:0] drain_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_count_r <= '0;
    end else if (i_kill_valid) begin
      drain_count_r <= DRAIN_W'(KILL_DRAIN - 1);
    end else if (drain_count_r != '0) begin
      drain_count_r <= drain_count_r - DRAIN_W'(1);
    end
  end

  assign o_drain_open = i_kill_valid || drain_count_r != '0;

  // Flag a replacing dispatch
  always_comb begin
    o_error = '0;
    o_error[IERR_REPLACE] = replace_hit != '0;
  end

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Valid bits and the drain counter
  localparam int UNGATED_FLOPS = NUM_ENTRIES + DRAIN_W;

  int unsigned total_flops;
  int unsigned enabled_flops;
  int unsigned entry_total[NUM_ENTRIES];
  int unsigned entry_enabled[NUM_ENTRIES];

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry_count
    assign entry_total[e] = g_shape[e].u_shape_gate.total_flops
        + g_progress[e].u_progress_gate.total_flops;
    assign entry_enabled[e] = g_shape[e].u_shape_gate.enabled_flops
        + g_progress[e].u_progress_gate.enabled_flops;
  end

  always_comb begin
    total_flops   = UNGATED_FLOPS + u_older_gate.total_flops;
    enabled_flops = UNGATED_FLOPS + u_older_gate.enabled_flops;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      total_flops += entry_total[e];
      enabled_flops += entry_enabled[e];
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
  function automatic logic pos_before(step_pos_t a, step_pos_t b);
    return (a.group < b.group) || (a.group == b.group && a.field < b.field);
  endfunction

  a_cut_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_entry_cut & ~valid_r) == '0 && (o_entry_free & ~o_entry_cut) == '0);

  a_no_replacing_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) replace_hit == '0);

  for (genvar c = 0; c < NUM_ENTRIES; c++) begin : g_entry_checks
    for (genvar d = 0; d < NUM_ENTRIES; d++) begin : g_pair_checks
      if (c < d) begin : g_order
        a_older_antisymmetric :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            !(o_entry_older[c][d] && o_entry_older[d][c]));

        a_older_total :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            valid_r[c] && valid_r[d] |-> o_entry_older[c][d] || o_entry_older[d][c]);
      end
    end

    a_older_only_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_entry_older[c] & ~valid_r) == '0 && (valid_r[c] || o_entry_older[c] == '0));

    a_not_older_than_itself :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_entry_older[c][c]);

    a_accept_behind_form :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[c] |-> !pos_before(
        o_entry_form[c], o_entry_accept[c]
    ));

    a_positions_from_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[c] |-> o_entry_accept[c].group >= group_end_t'(o_entry_shape[c].first_group)
        && o_entry_form[c].field <= o_entry_shape[c].nf_m1
        && o_entry_accept[c].field <= o_entry_shape[c].nf_m1);

    group_end_t range_limit;

    assign range_limit = group_end_t'(o_entry_shape[c].first_group) + group_end_t'(MAX_GROUPS);

    a_end_within_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[c] |-> o_entry_end[c] <= range_limit && o_entry_form[c].group <= range_limit);

    a_form_with_step_left :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        form_hit[c] |-> valid_r[c] && o_entry_form[c].group < o_entry_end[c]);

    a_take_of_formed_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take_hit[c] |-> valid_r[c] && pos_before(
        o_entry_accept[c], o_entry_form[c]
    ));
  end

  function automatic logic [VL_W-1:0] lower_stop(stop_t stop);
    logic [VL_W-1:0] elem;
    elem = '1;
    if (stop.ans_valid) elem = stop.ans_elem;
    if (stop.irq_valid && stop.irq_elem < elem) elem = stop.irq_elem;
    return elem;
  endfunction

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_end_checks
    a_stop_end_of_lower_stop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stop_hit[e] |-> g_progress[e].stop_end == stop_end_group(
        o_entry_shape[e], g_progress[e].end_r, lower_stop(o_entry_stop[e])
    ));

    a_end_falls :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[e] && !alloc_onehot[e] |=> g_progress[e].end_r <= $past(
        g_progress[e].end_r
    ));
  end

  for (genvar f = 0; f < NUM_FUS; f++) begin : g_fu_checks
    a_form_own_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_form_valid[f] |-> o_entry_shape[i_form_tag[f]].fu == op_class_e'(f));

    a_take_own_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_take_valid[f] |-> o_entry_shape[i_take_tag[f]].fu == op_class_e'(f));
  end

  a_drain_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kill_valid |=> o_drain_open ##1 o_drain_open ##1 o_drain_open);
`endif

endmodule
