// Lane issue and chaining scoreboard types

package avc_issue_pkg;

  import avc_pkg::*;

  // Sizes
  // The formal build reduces the register count by define; every other build takes 32.
`ifdef AVC_ISSUE_NUM_REGS
  localparam int NUM_REGS = `AVC_ISSUE_NUM_REGS;
`else
  localparam int NUM_REGS = 32;
`endif
  localparam int NUM_SRCS = 3;
  localparam int GROUP_REGS = 8;
  localparam int JOB_DEPTH = 2 * NUM_ENTRIES;
  localparam int BEAT_DEPTH = 3;

  // Derived widths
  localparam int REG_W = $clog2(NUM_REGS);
  localparam int COUNT_W = 2;
  localparam int GROUP_END_W = GROUP_W + 1;
  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int REG_ELEMS_LOG2 = $clog2(VLEN / 8);

  // Sticky error status bits
  typedef enum int unsigned {
    IERR_CPL_FREE     = 0,
    IERR_CPL_REG      = 1,
    IERR_SHAPE        = 2,
    IERR_REPLACE      = 3,
    IERR_JOB_OVERFLOW = 4
  } issue_err_bit_e;
  localparam int ISSUE_ERR_W = 5;

  typedef logic [REG_W-1:0] vreg_t;
  typedef logic [NUM_REGS-1:0] reg_mask_t;
  typedef logic [GROUP_END_W-1:0] group_end_t;

  // How the steps use a source operand
  typedef enum logic [2:0] {
    SRC_NONE   = 3'd0,
    SRC_STEP   = 3'd1,
    SRC_HALF   = 3'd2,
    SRC_DOUBLE = 3'd3,
    SRC_WHOLE  = 3'd4,
    SRC_FIRST  = 3'd5,
    SRC_INDEX  = 3'd6
  } src_use_e;

  // How the steps use the destination
  typedef enum logic [1:0] {
    DST_NONE = 2'd0,
    DST_STEP = 2'd1,
    DST_END  = 2'd2,
    DST_MASK = 2'd3
  } dst_use_e;

  // Source operand shape; count is log2 of the register count (of one field for a segment)
  typedef struct packed {
    src_use_e kind;
    vreg_t base;
    logic [COUNT_W-1:0] count;
    eew_e eew;
  } issue_src_t;

  // Destination shape
  typedef struct packed {
    dst_use_e kind;
    vreg_t base;
    logic [COUNT_W-1:0] count;
    eew_e eew;
  } issue_dst_t;

  // Dispatch payload, sent in the cycle in which the VCU accepts the instruction
  typedef struct packed {
    vcu_tag_t tag;
    scalar_tag_t stag;
    op_class_e fu;
    logic [VL_W-1:0] evl;
    logic [VSTART_W-1:0] vstart;
    eew_e eew;
    logic [FIELD_W-1:0] nf_m1;
    logic masked;
    issue_dst_t dst;
    issue_src_t [NUM_SRCS-1:0] src;
  } issue_disp_t;

  // One step on an FU's issue port
  // dst_reg and src_reg name the first register of each operand that the step uses; the
  // masks name every register it reads and writes.
  typedef struct packed {
    vcu_tag_t tag;
    logic [GROUP_W-1:0] group;
    logic [FIELD_W-1:0] field;
    logic [ELEM_W-1:0] elem_lo;
    logic [ELEM_W-1:0] elem_hi;
    logic [NUM_LANES-1:0] lanes;
    logic first;
    logic last;
    vreg_t dst_reg;
    vreg_t [NUM_SRCS-1:0] src_reg;
    reg_mask_t read_regs;
    reg_mask_t write_regs;
  } issue_step_t;

  // Entry as held in the table
  // end_group is one past the last group that still issues; it falls when the entry is
  // stopped. malformed marks a shape whose offsets or group range do not fit eight registers.
  typedef struct packed {
    scalar_tag_t stag;
    op_class_e fu;
    logic [VL_W-1:0] evl;
    logic [VSTART_W-1:0] vstart;
    eew_e eew;
    logic [FIELD_W-1:0] nf_m1;
    logic masked;
    logic malformed;
    issue_dst_t dst;
    issue_src_t [NUM_SRCS-1:0] src;
    logic [GROUP_W-1:0] first_group;
  } issue_shape_t;

  // Step position inside an entry, group-major
  typedef struct packed {
    group_end_t group;
    logic [FIELD_W-1:0] field;
  } step_pos_t;

  // Mask and index reads of one memory instruction
  typedef struct packed {
    vcu_tag_t tag;
    logic masked;
    logic indexed;
    vreg_t index_base;
    logic [GROUP_W-1:0] index_first;
    logic [GROUP_W-1:0] index_last;
  } issue_job_t;

  // Elements per group as a shift
  function automatic logic [2:0] group_shift(eew_e eew);
    return 3'(REG_ELEMS_LOG2 - int'(eew));
  endfunction

  // Place an eight-register pattern at a base register, wrapping past the last register
  function automatic reg_mask_t place_regs(logic [GROUP_REGS-1:0] pattern, vreg_t base);
    logic [2*NUM_REGS-1:0] wide;
    wide = {{(2 * NUM_REGS - GROUP_REGS) {1'b0}}, pattern} << base;
    return wide[NUM_REGS-1:0] | wide[2*NUM_REGS-1:NUM_REGS];
  endfunction

  // Registers of a group of 2^count registers
  function automatic logic [GROUP_REGS-1:0] count_pattern(logic [COUNT_W-1:0] count);
    return GROUP_REGS'((1 << (1 << count)) - 1);
  endfunction

  // Register offset of field f of group g for a per-step operand
  function automatic logic [GROUP_W-1:0] step_offset(logic [COUNT_W-1:0] count,
                                                      logic [GROUP_W-1:0] group,
                                                      logic [FIELD_W-1:0] field);
    return GROUP_W'((int'(field) << count) + int'(group));
  endfunction

  // Element range of a step: [lo, hi] inside [vstart, evl)
  // Only groups from the first group on are asked for. The first group holds vstart and every
  // later group starts above it, so an equality stands in for the compare with vstart, which is
  // on the lane path.
  function automatic logic [ELEM_W-1:0] step_elem_lo(issue_shape_t shape, logic [GROUP_W-1:0] group);
    logic [VL_W-1:0] group_lo;
    group_lo = VL_W'(group) << group_shift(shape.eew);
    return (group == shape.first_group) ? shape.vstart : ELEM_W'(group_lo);
  endfunction

  function automatic logic [ELEM_W-1:0] step_elem_hi(issue_shape_t shape, logic [GROUP_W-1:0] group);
    logic [VL_W:0] group_end;
    group_end = (VL_W + 1)'(int'(group) + 1) << group_shift(shape.eew);
    return (group_end < (VL_W + 1)'(shape.evl)) ? ELEM_W'(group_end - 1) : ELEM_W'(shape.evl - 1);
  endfunction

  // Element one past a step's last, min(evl, (g+1)*E)
  function automatic logic [VL_W-1:0] step_elem_end(issue_shape_t shape, logic [GROUP_W-1:0] group);
    logic [VL_W:0] group_end;
    group_end = (VL_W + 1)'(int'(group) + 1) << group_shift(shape.eew);
    return (group_end < (VL_W + 1)'(shape.evl)) ? VL_W'(group_end) : shape.evl;
  endfunction

  // Lanes that hold the bits of elements [lo, end) at 2^shift bits an element, modulo VLEN
  // The span takes the exclusive end, which keeps a decrement and an increment off the path.
  function automatic logic [NUM_LANES-1:0] span_lanes(logic [ELEM_W-1:0] lo, logic [VL_W-1:0] end_elem,
                                                      logic [2:0] shift);
    logic [ELEM_W+6:0] first_bit;
    logic [ELEM_W+6:0] end_bit;
    logic [ELEM_W+6:0] first_span_lane;
    logic [ELEM_W+6:0] last_span_lane;
    logic [LANE_W-1:0] first_lane;
    logic [LANE_W-1:0] last_lane;
    logic [NUM_LANES-1:0] lanes;
    first_bit = (ELEM_W + 7)'(lo) << shift;
    end_bit = (ELEM_W + 7)'(end_elem) << shift;

    // Count the lanes before the modulo, because a span shorter than VLEN can still wrap into
    // the lane that it starts in.
    first_span_lane = first_bit >> $clog2(LANE_BITS);
    last_span_lane = (end_bit - (ELEM_W + 7)'(1)) >> $clog2(LANE_BITS);
    if (last_span_lane - first_span_lane >= (ELEM_W + 7)'(NUM_LANES - 1)) return '1;
    first_lane = LANE_W'(first_span_lane);
    last_lane = LANE_W'(last_span_lane);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (first_lane <= last_lane) lanes[l] = (l >= int'(first_lane)) && (l <= int'(last_lane));
      else lanes[l] = (l >= int'(first_lane)) || (l <= int'(last_lane));
    end
    return lanes;
  endfunction

  // Registers that one step reads
  function automatic reg_mask_t step_read_regs(issue_shape_t shape, logic [GROUP_W-1:0] group,
                                               logic [FIELD_W-1:0] field, logic first);
    reg_mask_t regs;
    regs = '0;
    for (int s = 0; s < NUM_SRCS; s++) begin
      logic [GROUP_REGS-1:0] pattern;
      pattern = '0;
      case (shape.src[s].kind)
        SRC_STEP:   pattern[step_offset(shape.src[s].count, group, field)] = 1'b1;
        SRC_HALF:   pattern[group>>1] = 1'b1;
        SRC_DOUBLE: begin
          pattern[{group[GROUP_W-2:0], 1'b0}] = 1'b1;
          pattern[{group[GROUP_W-2:0], 1'b1}] = 1'b1;
        end
        SRC_WHOLE:  pattern = count_pattern(shape.src[s].count);
        SRC_FIRST:  pattern[0] = first;
        default:    pattern = '0;
      endcase
      regs |= place_regs(pattern, shape.src[s].base);
    end
    if (shape.masked) regs[0] = 1'b1;
    return regs;
  endfunction

  // Registers that one step writes; a destination written at the end counts for every step
  function automatic reg_mask_t step_write_regs(issue_shape_t shape, logic [GROUP_W-1:0] group,
                                                logic [FIELD_W-1:0] field);
    logic [GROUP_REGS-1:0] pattern;
    pattern = '0;
    case (shape.dst.kind)
      DST_STEP:         pattern[step_offset(shape.dst.count, group, field)] = 1'b1;
      DST_END, DST_MASK: pattern[0] = 1'b1;
      default:          pattern = '0;
    endcase
    return place_regs(pattern, shape.dst.base);
  endfunction

  // Lanes of one step
  // The span is formed once for each element width and once for mask bits, each by a constant
  // shift, and an operand's width only selects among them. This keeps the shifter and the width
  // select off the span's carry chain.
  function automatic logic [NUM_LANES-1:0] step_lanes(issue_shape_t shape, logic [GROUP_W-1:0] group,
                                                      logic first);
    logic [ELEM_W-1:0] lo;
    logic [VL_W-1:0] end_elem;
    logic [NUM_LANES-1:0] width_lanes[4];
    logic [NUM_LANES-1:0] mask_lanes;
    logic [NUM_LANES-1:0] lanes;
    lo = step_elem_lo(shape, group);
    end_elem = step_elem_end(shape, group);
    for (int w = 0; w < 4; w++) width_lanes[w] = span_lanes(lo, end_elem, 3'(3 + w));
    mask_lanes = span_lanes(lo, end_elem, 3'd0);
    lanes = '0;
    case (shape.dst.kind)
      DST_STEP: lanes |= width_lanes[shape.dst.eew];
      DST_MASK: lanes |= mask_lanes;
      DST_END:  lanes[0] = 1'b1;
      default:  lanes = lanes;
    endcase
    for (int s = 0; s < NUM_SRCS; s++) begin
      case (shape.src[s].kind)
        SRC_STEP, SRC_HALF, SRC_DOUBLE: lanes |= width_lanes[shape.src[s].eew];
        SRC_WHOLE: lanes = '1;
        SRC_FIRST: lanes[0] = lanes[0] | first;
        default:   lanes = lanes;
      endcase
    end
    if (shape.masked) lanes |= mask_lanes;
    if (shape.fu == FU_PERM) lanes = '1;
    return lanes;
  endfunction

  // Next step position, group-major
  function automatic step_pos_t step_next(step_pos_t pos, logic [FIELD_W-1:0] nf_m1);
    step_pos_t next;
    if (pos.field == nf_m1) begin
      next.group = pos.group + 1'b1;
      next.field = '0;
    end else begin
      next.group = pos.group;
      next.field = pos.field + 1'b1;
    end
    return next;
  endfunction

  // Find a per-step offset among the steps left
  // Offset o is field f of group o - f * 2^count for every field f, because a well-formed shape
  // may have more groups than its operand's register count. Each count is taken as a constant,
  // so every group and field below compares with a constant.
  function automatic logic offset_left(int offset, logic [COUNT_W-1:0] count,
                                       logic [FIELD_W-1:0] nf_m1, step_pos_t from,
                                       group_end_t end_group);
    logic left;
    left = 1'b0;
    for (int log_regs = 0; log_regs < 2 ** COUNT_W; log_regs++) begin
      for (int field = 0; field < 2 ** FIELD_W; field++) begin
        int group;
        group = offset - (field << log_regs);
        if (group >= 0 && count == COUNT_W'(log_regs) && FIELD_W'(field) <= nf_m1
            && group_end_t'(group) < end_group && (group_end_t'(group) > from.group
            || (group_end_t'(group) == from.group && FIELD_W'(field) >= from.field))) begin
          left = 1'b1;
        end
      end
    end
    return left;
  endfunction

  // Registers still read by the steps from position from to the end group
  // A malformed shape holds all eight offsets of each per-step and whole-group source.
  function automatic reg_mask_t range_read_regs(issue_shape_t shape, step_pos_t from,
                                                group_end_t end_group);
    reg_mask_t regs;
    logic any_step;
    any_step = from.group < end_group;
    regs = '0;
    for (int s = 0; s < NUM_SRCS; s++) begin
      logic [GROUP_REGS-1:0] pattern;
      pattern = '0;
      for (int o = 0; o < GROUP_REGS; o++) begin
        case (shape.src[s].kind)
          SRC_STEP:   pattern[o] = offset_left(o, shape.src[s].count, shape.nf_m1, from, end_group);
          SRC_HALF:   pattern[o] = any_step && (2 * o + 1 >= int'(from.group)) && (2 * o < int'(end_group));
          SRC_DOUBLE: pattern[o] = ((o >> 1) >= int'(from.group)) && ((o >> 1) < int'(end_group));
          default:    pattern[o] = 1'b0;
        endcase
      end
      case (shape.src[s].kind)
        SRC_WHOLE: pattern = any_step ? count_pattern(shape.src[s].count) : '0;
        SRC_FIRST: pattern[0] = any_step && from.group == group_end_t'(shape.first_group) && from.field == '0;
        default:   pattern = pattern;
      endcase
      if (shape.malformed && any_step
          && shape.src[s].kind inside {SRC_STEP, SRC_HALF, SRC_DOUBLE, SRC_WHOLE}) begin
        pattern = '1;
      end
      regs |= place_regs(pattern, shape.src[s].base);
    end
    if (shape.masked && any_step) regs[0] = 1'b1;
    return regs;
  endfunction

  // Registers written by the steps of the groups below the end group
  function automatic reg_mask_t range_write_regs(issue_shape_t shape, group_end_t end_group);
    logic [GROUP_REGS-1:0] pattern;
    logic any_step;
    step_pos_t first;
    any_step = group_end_t'(shape.first_group) < end_group;
    first = '{group: group_end_t'(shape.first_group), field: '0};
    pattern = '0;
    case (shape.dst.kind)
      DST_STEP: begin
        for (int o = 0; o < GROUP_REGS; o++) begin
          pattern[o] = offset_left(o, shape.dst.count, shape.nf_m1, first, end_group);
        end
        if (shape.malformed && any_step) pattern = '1;
      end
      DST_END, DST_MASK: pattern[0] = any_step;
      default: pattern = '0;
    endcase
    return place_regs(pattern, shape.dst.base);
  endfunction

  // Stops of one entry by this cycle's notices
  // The stop of the event and that of the interrupt accept are kept apart, so that a compare with
  // the stop takes both at once and the lower one wins without a compare of the two elements.
  typedef struct packed {
    logic ans_valid;
    logic [VL_W-1:0] ans_elem;
    logic irq_valid;
    logic [VL_W-1:0] irq_elem;
  } stop_t;

  function automatic stop_t notice_stop(logic ans_valid, answer_t ans, logic irq_valid,
                                        irq_accept_t irq, vcu_tag_t tag);
    stop_t stop;
    stop.ans_valid = ans_valid && ans.tag == tag && (ans.kind == ANS_TRAP || ans.kind == ANS_TRIM);
    stop.ans_elem = (ans.kind == ANS_TRAP) ? VL_W'(ans.vstart) : ans.vl;
    stop.irq_valid = irq_valid && irq.tag == tag && !irq.after && !irq.idle;
    stop.irq_elem = VL_W'(irq.vstart);
    return stop;
  endfunction

  // Find a stop at or below an element
  function automatic logic stop_reaches(stop_t stop, logic [VL_W-1:0] elem);
    return (stop.ans_valid && stop.ans_elem <= elem) || (stop.irq_valid && stop.irq_elem <= elem);
  endfunction

  // End group after a stop at an element: groups whose first element g*E is below it stay
  function automatic group_end_t stop_end_group(issue_shape_t shape, group_end_t end_group,
                                                logic [VL_W-1:0] elem);
    logic [VL_W-1:0] whole_groups;
    logic part_group;
    logic [VL_W:0] ceil_group;

    // Round up by the low bits instead of an add across the element
    whole_groups = elem >> group_shift(shape.eew);
    part_group = (elem & VL_W'((1 << group_shift(shape.eew)) - 1)) != '0;
    ceil_group = (VL_W + 1)'(whole_groups) + (VL_W + 1)'(part_group);
    if (ceil_group <= (VL_W + 1)'(shape.first_group)) return group_end_t'(shape.first_group);
    return (ceil_group < (VL_W + 1)'(end_group)) ? group_end_t'(ceil_group) : end_group;
  endfunction

endpackage
