// Lane issue dispatch stage

module avc_issue_intake
  import avc_pkg::*;
  import avc_issue_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input logic        i_disp_valid,
    input issue_disp_t i_disp,

    input logic                   i_kill_valid,
    input logic [NUM_ENTRIES-1:0] i_kill_mask,

    output logic         o_alloc_valid,
    output vcu_tag_t     o_alloc_tag,
    output issue_shape_t o_alloc_shape,
    output group_end_t   o_alloc_end,
    output reg_mask_t    o_alloc_write_regs,
    output reg_mask_t    o_alloc_opnd_regs,
    output logic         o_alloc_job_valid,
    output issue_job_t   o_alloc_job,

    output logic [ISSUE_ERR_W-1:0] o_error
);

  localparam int WIDE_W = VL_W + 2;

  typedef logic [WIDE_W-1:0] wide_t;

  // Hold the decoded shape
  // It is worked out in the dispatch cycle, so the stage cycle only applies the notices.
  typedef struct packed {
    logic malformed;
    logic [GROUP_W-1:0] first_group;
    group_end_t end_group;
    logic owes_beats;
    logic indexed;
    vreg_t index_base;
    logic [GROUP_W-1:0] index_first;
    logic [GROUP_W-1:0] index_count_m1;
  } decode_t;

  localparam int STAGE_BITS = $bits(issue_disp_t) + $bits(decode_t);

  // Find the group range
  // The range is worked out wide and cut after group 7, the last group that the step port can
  // name. A range that starts past group 7 has no steps, and so owes no operand reads.
  logic has_steps;
  logic [2:0] shift;
  wide_t first_wide;
  wide_t last_wide;
  logic [GROUP_W-1:0] first_group;
  group_end_t end_group;

  assign shift = group_shift(i_disp.eew);
  assign first_wide = wide_t'(i_disp.vstart) >> shift;
  assign last_wide = (wide_t'(i_disp.evl) - wide_t'(1)) >> shift;
  assign has_steps = VL_W'(i_disp.vstart) < i_disp.evl && first_wide < wide_t'(MAX_GROUPS);
  assign first_group = has_steps ? GROUP_W'(first_wide) : '0;

  always_comb begin
    if (!has_steps) begin
      end_group = '0;
    end else if (last_wide >= wide_t'(MAX_GROUPS)) begin
      end_group = group_end_t'(MAX_GROUPS);
    end else begin
      end_group = group_end_t'(last_wide) + group_end_t'(1);
    end
  end

  // Find the index registers
  logic indexed;
  vreg_t index_base;
  eew_e index_eew;
  logic [2:0] index_shift;
  wide_t index_first_wide;
  wide_t index_last_wide;
  wide_t index_span;
  logic [GROUP_W-1:0] index_first;
  logic [GROUP_W-1:0] index_count_m1;

  always_comb begin
    indexed = 1'b0;
    index_base = '0;
    index_eew = EEW_8;
    for (int s = NUM_SRCS - 1; s >= 0; s--) begin
      if (i_disp.src[s].kind == SRC_INDEX) begin
        indexed = 1'b1;
        index_base = i_disp.src[s].base;
        index_eew = i_disp.src[s].eew;
      end
    end
  end

  assign index_shift = group_shift(index_eew);
  assign index_first_wide = has_steps ? wide_t'(i_disp.vstart) >> index_shift : '0;
  assign index_last_wide = has_steps ? (wide_t'(i_disp.evl) - wide_t'(1)) >> index_shift : '0;
  assign index_span = index_last_wide - index_first_wide;
  assign index_first = GROUP_W'(index_first_wide);
  assign index_count_m1 = (index_span >= wide_t'(GROUP_REGS)) ? GROUP_W'(GROUP_REGS - 1)
      : GROUP_W'(index_span);

  // Check the operand shapes
  // Each operand's highest register offset is taken before the modulo, and the group range
  // before it is cut.
  function automatic wide_t top_offset(src_use_e kind, logic [COUNT_W-1:0] count,
                                       logic [FIELD_W-1:0] nf_m1, wide_t last);
    case (kind)
      SRC_STEP:   return (wide_t'(nf_m1) << count) + last;
      SRC_HALF:   return last >> 1;
      SRC_DOUBLE: return (last << 1) + wide_t'(1);
      default:    return '0;
    endcase
  endfunction

  function automatic logic base_misaligned(vreg_t base, logic [COUNT_W-1:0] count);
    return (base & vreg_t'((1 << count) - 1)) != '0;
  endfunction

  // Each check takes the whole dispatch and reads only its lengths and operand shapes.
  /* verilator lint_off UNUSEDSIGNAL */

  // Find a malformed shape
  // A range that reaches past group 7 cannot name its groups on the step port, so it is
  // malformed even when no operand offset shows it. So is an index range that reaches past
  // index group 7, of which only the first eight groups are read, modulo 8.
  function automatic logic shape_malformed(issue_disp_t disp);
    logic  steps;
    wide_t last;
    wide_t last_index;
    wide_t top;
    logic  offset_bad;
    logic  index_bad;
    steps = VL_W'(disp.vstart) < disp.evl;
    last = (wide_t'(disp.evl) - wide_t'(1)) >> group_shift(disp.eew);
    top = (disp.dst.kind == DST_STEP) ? top_offset(SRC_STEP, disp.dst.count, disp.nf_m1, last) : '0;
    offset_bad = top >= wide_t'(GROUP_REGS);
    index_bad = 1'b0;
    for (int s = 0; s < NUM_SRCS; s++) begin
      last_index = (wide_t'(disp.evl) - wide_t'(1)) >> group_shift(disp.src[s].eew);
      top = top_offset(disp.src[s].kind, disp.src[s].count, disp.nf_m1, last);
      offset_bad |= disp.src[s].kind inside {SRC_STEP, SRC_HALF, SRC_DOUBLE}
          && top >= wide_t'(GROUP_REGS);
      index_bad |= disp.src[s].kind == SRC_INDEX && last_index >= wide_t'(GROUP_REGS);
    end
    return steps && (last >= wide_t'(MAX_GROUPS) || offset_bad || index_bad);
  endfunction

  // Find a base that is not aligned or an operand past v31
  // An operand runs past v31 when its base plus its declared registers, nf*G for a per-step
  // operand, exceeds the register count.
  function automatic wide_t declared_regs(logic per_step, logic [COUNT_W-1:0] count,
                                          logic [FIELD_W-1:0] nf_m1);
    return per_step ? (wide_t'(nf_m1) + wide_t'(1)) << count : wide_t'(1) << count;
  endfunction

  function automatic logic shape_misplaced(issue_disp_t disp);
    logic  misplaced;
    wide_t last_reg;
    last_reg = wide_t'(disp.dst.base) +
        declared_regs(disp.dst.kind == DST_STEP, disp.dst.count, disp.nf_m1);
    misplaced = disp.dst.kind != DST_NONE &&
        (base_misaligned(disp.dst.base, disp.dst.count) || last_reg > wide_t'(NUM_REGS));
    for (int s = 0; s < NUM_SRCS; s++) begin
      last_reg = wide_t'(disp.src[s].base) +
          declared_regs(disp.src[s].kind == SRC_STEP, disp.src[s].count, disp.nf_m1);
      misplaced |= disp.src[s].kind != SRC_NONE && (base_misaligned(
          disp.src[s].base, disp.src[s].count
      ) || last_reg > wide_t'(NUM_REGS));
    end
    return misplaced;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Describe the operand reads
  logic owes_beats;

  assign owes_beats = (i_disp.fu == FU_LOAD || i_disp.fu == FU_STORE) && has_steps
      && (i_disp.masked || indexed);

  // Gather the decode
  decode_t decode;

  always_comb begin
    decode.malformed = shape_malformed(i_disp);
    decode.first_group = first_group;
    decode.end_group = end_group;
    decode.owes_beats = owes_beats;
    decode.indexed = indexed;
    decode.index_base = index_base;
    decode.index_first = index_first;
    decode.index_count_m1 = index_count_m1;
  end

  // Hold the dispatch and its decode for one cycle
  logic stage_valid_r;
  logic stage_gclk;
  issue_disp_t stage_r;
  decode_t decode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= i_disp_valid;
    end
  end

  avc_clock_gate #(
      .FLOPS(STAGE_BITS)
  ) u_stage_gate (
      .i_clk    (i_clk),
      .i_enable (i_disp_valid),
      .i_test_en(i_test_en),
      .o_gclk   (stage_gclk)
  );

  always_ff @(posedge stage_gclk) begin
    stage_r  <= i_disp;
    decode_r <= decode;
  end

  // Build the shape
  always_comb begin
    o_alloc_shape = '0;
    o_alloc_shape.stag = stage_r.stag;
    o_alloc_shape.fu = stage_r.fu;
    o_alloc_shape.evl = stage_r.evl;
    o_alloc_shape.vstart = stage_r.vstart;
    o_alloc_shape.eew = stage_r.eew;
    o_alloc_shape.nf_m1 = stage_r.nf_m1;
    o_alloc_shape.masked = stage_r.masked;
    o_alloc_shape.malformed = decode_r.malformed;
    o_alloc_shape.dst = stage_r.dst;
    o_alloc_shape.src = stage_r.src;
    o_alloc_shape.first_group = decode_r.first_group;
  end

  // Ignore a stop that names the staged instruction
  // The VCU stops only an instruction that it dispatched at least two cycles before, so the
  // entry joins with its whole group range.
  assign o_alloc_end = decode_r.end_group;

  // Join the table unless killed
  logic killed;

  assign killed = i_kill_valid && i_kill_mask[stage_r.tag];
  assign o_alloc_valid = stage_valid_r && i_rst_n && !killed;
  assign o_alloc_tag = stage_r.tag;
  assign o_alloc_write_regs = range_write_regs(o_alloc_shape, o_alloc_end);
  assign o_alloc_job_valid = o_alloc_valid && decode_r.owes_beats;

  // Name the registers that the operand reads will read
  logic [GROUP_REGS-1:0] index_pattern;

  always_comb begin
    for (int k = 0; k < GROUP_REGS; k++) begin
      index_pattern[k] = decode_r.indexed
          && (GROUP_W'(k) - decode_r.index_first) <= decode_r.index_count_m1;
    end
  end

  always_comb begin
    o_alloc_opnd_regs = '0;
    if (decode_r.owes_beats) begin
      o_alloc_opnd_regs = place_regs(index_pattern, decode_r.index_base);
      o_alloc_opnd_regs[0] = o_alloc_opnd_regs[0] || stage_r.masked;
    end
  end

  always_comb begin
    o_alloc_job = '0;
    o_alloc_job.tag = stage_r.tag;
    o_alloc_job.masked = stage_r.masked;
    o_alloc_job.indexed = decode_r.indexed;
    o_alloc_job.index_base = decode_r.index_base;
    o_alloc_job.index_first = decode_r.index_first;
    o_alloc_job.index_last = decode_r.index_first + decode_r.index_count_m1;
  end

  // Flag a shape that is not well-formed
  // The placement checks only set the error bit, so they are made in the stage cycle.
  logic well_formed;

  assign well_formed = !decode_r.malformed && !shape_misplaced(stage_r);

  always_comb begin
    o_error = '0;
    o_error[IERR_SHAPE] = o_alloc_valid && !well_formed;
  end

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Stage valid bit
  localparam int UNGATED_FLOPS = 1;

  int unsigned total_flops;
  int unsigned enabled_flops;

  assign total_flops   = UNGATED_FLOPS + u_stage_gate.total_flops;
  assign enabled_flops = UNGATED_FLOPS + u_stage_gate.enabled_flops;
`endif

  // Assertions
`ifndef SYNTHESIS
  a_dispatch_well_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> well_formed);

  a_end_within_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid |-> o_alloc_end >= group_end_t'(decode_r.first_group)
      && o_alloc_end <= group_end_t'(MAX_GROUPS));

  a_no_steps_no_regs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid && decode_r.end_group == '0 |-> o_alloc_end == '0 && o_alloc_write_regs == '0
      && o_alloc_opnd_regs == '0 && !o_alloc_job_valid);

  a_job_reads_regs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_job_valid |-> o_alloc_opnd_regs != '0);
`endif

endmodule
