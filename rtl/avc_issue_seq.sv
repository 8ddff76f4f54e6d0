// FU step sequencer

module avc_issue_seq
  import avc_pkg::*;
  import avc_issue_pkg::*;
#(
    parameter op_class_e FU = FU_LOAD
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // New entry
    input logic         i_alloc_valid,
    input vcu_tag_t     i_alloc_tag,
    // Only the FU and the first group of the new entry are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_shape_t i_alloc_shape,
    /* verilator lint_on UNUSEDSIGNAL */
    input group_end_t   i_alloc_end,

    // Entries
    input logic         [NUM_ENTRIES-1:0] i_entry_valid,
    input issue_shape_t                   i_entry_shape [NUM_ENTRIES],
    input logic         [NUM_ENTRIES-1:0] i_entry_older [NUM_ENTRIES],
    input step_pos_t                      i_entry_form  [NUM_ENTRIES],
    // The accept position is read by the assertions alone.
    /* verilator lint_off UNUSEDSIGNAL */
    input step_pos_t                      i_entry_accept[NUM_ENTRIES],
    /* verilator lint_on UNUSEDSIGNAL */
    input group_end_t                     i_entry_end   [NUM_ENTRIES],
    input logic         [NUM_ENTRIES-1:0] i_entry_cut,
    input stop_t                          i_entry_stop  [NUM_ENTRIES],

    // Candidate step and its hold
    output logic      o_cand_valid,
    output vcu_tag_t  o_cand_tag,
    output reg_mask_t o_cand_read,
    output reg_mask_t o_cand_write,
    input  logic      i_cand_hold,

    // Position updates
    output logic     o_form_valid,
    output vcu_tag_t o_form_tag,
    output logic     o_take_valid,
    output vcu_tag_t o_take_tag,

    // Issue port
    output logic        o_step_valid,
    output issue_step_t o_step,
    input  logic        i_step_ready
);

  localparam int SHAPE_W = $bits(issue_shape_t);
  localparam int POS_W = $bits(step_pos_t);

  // Find the entries of this FU with steps left
  logic [NUM_ENTRIES-1:0] pending;

  always_comb begin
    for (int d = 0; d < NUM_ENTRIES; d++) begin
      pending[d] = i_entry_valid[d] && i_entry_shape[d].fu == FU
          && i_entry_form[d].group < i_entry_end[d];
    end
  end

  // Keep the head as a one-hot register
  // The head is the oldest entry of this FU with steps left. It is found from the next state of
  // the table, once as if the candidate is loaded in this cycle and once as if it is not, and the
  // load picks one, so the head select stays off the path from the hold to the issue register.
  logic [NUM_ENTRIES-1:0] head_r;
  logic [NUM_ENTRIES-1:0] stays;
  logic [NUM_ENTRIES-1:0] advances;
  logic [NUM_ENTRIES-1:0] stays_after_load;
  logic [NUM_ENTRIES-1:0] head_if_load;
  logic [NUM_ENTRIES-1:0] head_if_idle;
  logic new_pending;
  logic load;

  function automatic logic [NUM_ENTRIES-1:0] oldest(logic [NUM_ENTRIES-1:0] candidates,
                                                    logic [NUM_ENTRIES-1:0] older[NUM_ENTRIES]);
    logic [NUM_ENTRIES-1:0] onehot;
    for (int d = 0; d < NUM_ENTRIES; d++) begin
      onehot[d] = candidates[d] && (older[d] & candidates) == '0;
    end
    return onehot;
  endfunction

  // Find the entries that keep steps after this cycle
  // A stop drops a group exactly when the group's first element g*E is at or above it. The compare
  // takes g*E and not the step's first element, so a first group that starts below vstart keeps
  // its step under a stop at vstart, as stop_end_group does.
  always_comb begin
    for (int d = 0; d < NUM_ENTRIES; d++) begin
      group_end_t next_group;
      logic [VL_W-1:0] form_start;
      logic [VL_W-1:0] next_start;
      next_group = step_next(i_entry_form[d], i_entry_shape[d].nf_m1).group;
      form_start = VL_W'(i_entry_form[d].group) << group_shift(i_entry_shape[d].eew);
      next_start = VL_W'(next_group) << group_shift(i_entry_shape[d].eew);
      stays[d] = pending[d] && !i_entry_cut[d]
          && !stop_reaches(i_entry_stop[d], form_start);
      advances[d] = pending[d] && !i_entry_cut[d] && next_group < i_entry_end[d]
          && !stop_reaches(i_entry_stop[d], next_start);
    end
  end

  assign new_pending = i_alloc_valid && i_alloc_shape.fu == FU
      && group_end_t'(i_alloc_shape.first_group) < i_alloc_end;
  assign stays_after_load = (stays & ~head_r) | (advances & head_r);

  always_comb begin
    head_if_load = oldest(stays_after_load, i_entry_older);
    head_if_idle = oldest(stays, i_entry_older);
    for (int d = 0; d < NUM_ENTRIES; d++) begin
      if (stays_after_load == '0) head_if_load[d] = new_pending && i_alloc_tag == vcu_tag_t'(d);
      if (stays == '0) head_if_idle[d] = new_pending && i_alloc_tag == vcu_tag_t'(d);
    end
  end

  // An FU with no head gets one only from a new entry, so the register sleeps without either.
  logic head_gclk;

  avc_clock_gate #(
      .FLOPS(NUM_ENTRIES)
  ) u_head_gate (
      .i_clk    (i_clk),
      .i_enable (!i_rst_n || i_alloc_valid || head_r != '0),
      .i_test_en(i_test_en),
      .o_gclk   (head_gclk)
  );

  always_ff @(posedge head_gclk) begin
    if (!i_rst_n) begin
      head_r <= '0;
    end else begin
      head_r <= load ? head_if_load : head_if_idle;
    end
  end

  logic head_valid;
  vcu_tag_t head_tag;

  always_comb begin
    head_tag = '0;
    for (int d = 0; d < NUM_ENTRIES; d++) begin
      if (head_r[d]) head_tag = vcu_tag_t'(d);
    end
  end

  assign head_valid = head_r != '0;

  // Select the head's shape and position
  logic [SHAPE_W-1:0] shape_bits;
  logic [POS_W-1:0] pos_bits;
  logic [GROUP_END_W-1:0] end_bits;
  issue_shape_t shape;
  step_pos_t pos;
  group_end_t end_group;

  always_comb begin
    shape_bits = '0;
    pos_bits   = '0;
    end_bits   = '0;
    for (int d = 0; d < NUM_ENTRIES; d++) begin
      shape_bits |= {SHAPE_W{head_r[d]}} & i_entry_shape[d];
      pos_bits |= {POS_W{head_r[d]}} & i_entry_form[d];
      end_bits |= {GROUP_END_W{head_r[d]}} & i_entry_end[d];
    end
  end

  assign shape = shape_bits;
  assign pos = pos_bits;
  assign end_group = end_bits;

  // Form the candidate step
  logic [GROUP_W-1:0] group;
  logic first;
  issue_step_t cand;

  assign group = pos.group[GROUP_W-1:0];
  assign first = pos.group == group_end_t'(shape.first_group) && pos.field == '0;

  always_comb begin
    cand.tag = head_tag;
    cand.group = group;
    cand.field = pos.field;
    cand.elem_lo = step_elem_lo(shape, group);
    cand.elem_hi = step_elem_hi(shape, group);
    cand.lanes = step_lanes(shape, group, first);
    cand.first = first;
    cand.last = pos.group + 1'b1 == end_group && pos.field == shape.nf_m1;
    cand.dst_reg = shape.dst.base;
    if (shape.dst.kind == DST_STEP) begin
      cand.dst_reg += vreg_t'(step_offset(shape.dst.count, group, pos.field));
    end
    for (int s = 0; s < NUM_SRCS; s++) begin
      cand.src_reg[s] = shape.src[s].base;
      case (shape.src[s].kind)
        SRC_STEP:   cand.src_reg[s] += vreg_t'(step_offset(shape.src[s].count, group, pos.field));
        SRC_HALF:   cand.src_reg[s] += vreg_t'(group) >> 1;
        SRC_DOUBLE: cand.src_reg[s] += vreg_t'({group[GROUP_W-2:0], 1'b0});
        default:    cand.src_reg[s] = shape.src[s].base;
      endcase
    end
    cand.read_regs  = step_read_regs(shape, group, pos.field, first);
    cand.write_regs = step_write_regs(shape, group, pos.field);
  end

  assign o_cand_valid = head_valid;
  assign o_cand_tag   = head_tag;
  assign o_cand_read  = cand.read_regs;
  assign o_cand_write = cand.write_regs;

  // Decide the take, the drop and the load
  // A step that is dropped frees the issue register in its cycle, like a taken one. The head is
  // not loaded when it is cut or stopped at or below its candidate's group. Its own bit of stays
  // is formed again from its selected position and tag, which keeps the select across the
  // entries off the path from the stop to the load.
  logic valid_r;
  issue_step_t step_r;
  eew_e step_eew_r;
  logic [VL_W-1:0] step_start;
  logic [VL_W-1:0] head_start;
  logic head_stays;
  logic take;
  logic drop;
  logic room;

  assign step_start = VL_W'(step_r.group) << group_shift(step_eew_r);
  assign head_start = VL_W'(pos.group) << group_shift(shape.eew);
  assign head_stays = head_valid && pending[head_tag] && !i_entry_cut[head_tag]
      && !stop_reaches(i_entry_stop[head_tag], head_start);
  assign o_step_valid = valid_r && i_rst_n;
  assign take = o_step_valid && i_step_ready;
  assign drop = valid_r && (i_entry_cut[step_r.tag]
      || stop_reaches(i_entry_stop[step_r.tag], step_start));
  assign room = !valid_r || take || drop;
  assign load = i_rst_n && room && head_stays && !i_cand_hold;

  assign o_form_valid = load;
  assign o_form_tag = head_tag;
  assign o_take_valid = take;
  assign o_take_tag = step_r.tag;

  // Hold the presented step and its EEW
  logic step_gclk;

  avc_clock_gate #(
      .FLOPS($bits(issue_step_t) + $bits(eew_e))
  ) u_step_gate (
      .i_clk    (i_clk),
      .i_enable (load),
      .i_test_en(i_test_en),
      .o_gclk   (step_gclk)
  );

  always_ff @(posedge step_gclk) begin
    step_r     <= cand;
    step_eew_r <= shape.eew;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (load) begin
      valid_r <= 1'b1;
    end else if (take || drop) begin
      valid_r <= 1'b0;
    end
  end

  assign o_step = step_r;

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Issue register valid bit
  localparam int UNGATED_FLOPS = 1;

  int unsigned total_flops;
  int unsigned enabled_flops;

  assign total_flops   = UNGATED_FLOPS + u_head_gate.total_flops + u_step_gate.total_flops;
  assign enabled_flops = UNGATED_FLOPS + u_head_gate.enabled_flops + u_step_gate.enabled_flops;
`endif

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_ENTRIES-1:0] unfinished;
  step_pos_t step_pos;

  always_comb begin
    for (int d = 0; d < NUM_ENTRIES; d++) begin
      unfinished[d] = i_entry_valid[d] && i_entry_shape[d].fu == FU
          && i_entry_accept[d].group < i_entry_end[d];
    end
  end

  assign step_pos = '{group: group_end_t'(step_r.group), field: step_r.field};

  a_no_step_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_step_valid);

  a_step_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_step_valid && !i_step_ready && !drop |=> o_step_valid && $stable(
      o_step
  ));

  a_dropped_step_gone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop |=> !o_step_valid || o_step.tag != $past(
      o_step.tag
  ));

  a_step_of_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_step_valid |-> i_entry_valid[o_step.tag] && i_entry_shape[o_step.tag].fu == FU);

  a_step_eew_of_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_step_valid |-> step_eew_r == i_entry_shape[o_step.tag].eew);

  a_step_at_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_step_valid |-> i_entry_accept[o_step.tag] == step_pos);

  a_program_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_step_valid |-> (i_entry_older[o_step.tag] & unfinished) == '0);

  a_head_is_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r == oldest(
      pending, i_entry_older
  ));

  a_head_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_stays == ((stays & head_r) != '0));

  a_load_without_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !i_cand_hold);
`endif

endmodule
