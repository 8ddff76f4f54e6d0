// Memory instruction intake

module avc_mau_intake
  import avc_pkg::*;
  import avc_mau_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input  logic       i_instr_valid,
    input  mau_instr_t i_instr,
    output logic       o_instr_ready,

    input logic                       i_free_valid,
    input rec_idx_t                   i_free_rec,
    input logic     [NUM_ENTRIES-1:0] i_drain_killed,

    output logic        o_alloc,
    output rec_idx_t    o_alloc_rec,
    output mau_record_t o_alloc_record,
    output logic        o_alloc_start_wait,

    output logic     o_start_valid,
    output rec_idx_t o_start_rec,
    output vaddr_t   o_start_addr,

    output logic [MAU_ERR_W-1:0] o_error
);

  localparam int REG_ELEMS_LOG2 = $clog2(VLEN / 8);
  localparam int MAX_REGS = 8;

  // Find the element limit of nf register groups
  // nf * ceil(evl / E) <= 8 holds exactly when evl <= floor(8 / nf) * E, so each shape
  // compares evl with a constant and no product sits on the field check.
  function automatic logic [VL_W:0] group_limit(logic [FIELD_W-1:0] nf_m1, eew_e eew);
    logic [VL_W:0] limits[2**FIELD_W][4];
    for (int shape = 0; shape < 2 ** FIELD_W; shape++) begin
      for (int width = 0; width < 4; width++) begin
        limits[shape][width] = (VL_W + 1)'((MAX_REGS / (shape + 1)) << (REG_ELEMS_LOG2 - width));
      end
    end
    return limits[nf_m1][eew];
  endfunction

  // Check the fields
  logic mode_bad;
  logic evl_bad;
  logic groups_bad;
  logic index_bad;
  logic plain_bad;
  logic mask_bad;
  logic fields_bad;
  logic is_indexed;

  assign is_indexed = i_instr.mem_mode == MEM_INDEXED;
  assign mode_bad = !(i_instr.mem_mode inside {MEM_UNIT, MEM_STRIDED, MEM_INDEXED, MEM_FOF,
                                               MEM_WHOLE, MEM_MASK});
  assign evl_bad = i_instr.evl > VL_W'(MAX_ELEMS);
  assign groups_bad = {1'b0, i_instr.evl} > group_limit(i_instr.nf_m1, i_instr.eew);
  assign index_bad = is_indexed && ({1'b0, i_instr.evl} > group_limit('0, i_instr.idx_eew));
  assign plain_bad = (i_instr.mem_mode == MEM_WHOLE || i_instr.mem_mode == MEM_MASK)
      && (i_instr.nf_m1 != '0 || i_instr.masked);
  assign mask_bad = (i_instr.mem_mode == MEM_MASK) && (i_instr.eew != EEW_8);
  assign fields_bad = mode_bad || evl_bad || groups_bad || index_bad || plain_bad || mask_bad;

  // Take the instruction
  logic take;
  logic killed;
  logic has_elems;

  assign o_instr_ready = i_rst_n && i_free_valid;
  assign take = i_instr_valid && o_instr_ready;
  assign killed = i_drain_killed[i_instr.tag];
  assign has_elems = VL_W'(i_instr.vstart) < i_instr.evl;

  assign o_alloc = take && !killed && !fields_bad && has_elems;
  assign o_alloc_rec = i_free_rec;

  always_comb begin
    o_alloc_record = '0;
    o_alloc_record.tag = i_instr.tag;
    o_alloc_record.store = i_instr.store;
    o_alloc_record.mem_mode = i_instr.mem_mode;
    o_alloc_record.nf_m1 = i_instr.nf_m1;
    o_alloc_record.eew = i_instr.eew;
    o_alloc_record.idx_eew = i_instr.idx_eew;
    o_alloc_record.evl = i_instr.evl;
    o_alloc_record.vstart = i_instr.vstart;
    o_alloc_record.masked = i_instr.masked;
    o_alloc_record.start = i_instr.base;
    o_alloc_record.stride = i_instr.stride;
  end

  // Pick the step between elements
  // Indexed accesses add the index to the base, so only the other modes need an offset.
  vaddr_t step;
  logic   needs_offset;

  always_comb begin
    if (i_instr.mem_mode == MEM_STRIDED) begin
      step = i_instr.stride;
    end else begin
      step = VA_W'({1'b0, i_instr.nf_m1} + 4'd1) << i_instr.eew;
    end
  end

  assign needs_offset = !is_indexed && (i_instr.vstart != '0);
  assign o_alloc_start_wait = needs_offset;

  // Capture the multiply operands
  logic capture;
  logic capture_valid_r;
  logic capture_gclk;
  rec_idx_t capture_rec_r;
  vaddr_t capture_base_r;
  vaddr_t capture_step_r;
  logic [VSTART_W-1:0] capture_vstart_r;

  assign capture = o_alloc && needs_offset;

  avc_clock_gate #(
      .FLOPS(REC_W + 2 * VA_W + VSTART_W)
  ) u_capture_gate (
      .i_clk    (i_clk),
      .i_enable (capture),
      .i_test_en(i_test_en),
      .o_gclk   (capture_gclk)
  );

  always_ff @(posedge capture_gclk) begin
    capture_rec_r <= o_alloc_rec;
    capture_base_r <= i_instr.base;
    capture_step_r <= step;
    capture_vstart_r <= i_instr.vstart;
  end

  // Multiply vstart by the step and add the base
  // The partial products and the base are reduced to a sum and a carry, and
  // the low 28 bits are added in this stage. The next stage adds the upper 36
  // bits with the carry out of the low ones, and writes the record. Synthesis
  // built the former five-vector sum of the next stage as a chain that missed
  // the cycle, and builds each part here as a ripple chain that fits. The tree
  // below takes the eight partial products of an 8-bit vstart.
  localparam int LOW_W = 28;
  localparam int UPPER_W = VA_W - LOW_W;

  logic product_valid_r;
  logic product_gclk;
  rec_idx_t product_rec_r;
  logic [LOW_W-1:0] low_r;
  logic low_carry_r;
  logic [UPPER_W-1:0] upper_sum_r;
  logic [UPPER_W-1:0] upper_carry_r;

  // Add three vectors into a sum and a carry
  function automatic vaddr_t [1:0] add_3_2(vaddr_t a, vaddr_t b, vaddr_t c);
    add_3_2[0] = a ^ b ^ c;
    add_3_2[1] = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  vaddr_t reduced_sum;
  vaddr_t reduced_carry;
  logic [LOW_W:0] low_add;

  always_comb begin
    vaddr_t part[VSTART_W+1];
    vaddr_t first[6];
    vaddr_t second[4];
    vaddr_t third[3];

    // Form the partial products
    for (int k = 0; k < VSTART_W; k++) part[k] = capture_vstart_r[k] ? capture_step_r << k : '0;
    part[VSTART_W] = capture_base_r;

    // Reduce nine vectors to two
    {first[1], first[0]} = add_3_2(part[0], part[1], part[2]);
    {first[3], first[2]} = add_3_2(part[3], part[4], part[5]);
    {first[5], first[4]} = add_3_2(part[6], part[7], part[8]);
    {second[1], second[0]} = add_3_2(first[0], first[1], first[2]);
    {second[3], second[2]} = add_3_2(first[3], first[4], first[5]);
    {third[1], third[0]} = add_3_2(second[0], second[1], second[2]);
    third[2] = second[3];
    {reduced_carry, reduced_sum} = add_3_2(third[0], third[1], third[2]);

    // Add the low bits
    low_add = (LOW_W + 1)'(reduced_sum[LOW_W-1:0]) + (LOW_W + 1)'(reduced_carry[LOW_W-1:0]);
  end

  avc_clock_gate #(
      .FLOPS(REC_W + LOW_W + 1 + 2 * UPPER_W)
  ) u_product_gate (
      .i_clk    (i_clk),
      .i_enable (capture_valid_r),
      .i_test_en(i_test_en),
      .o_gclk   (product_gclk)
  );

  always_ff @(posedge product_gclk) begin
    product_rec_r <= capture_rec_r;
    low_r <= low_add[LOW_W-1:0];
    low_carry_r <= low_add[LOW_W];
    upper_sum_r <= reduced_sum[VA_W-1:LOW_W];
    upper_carry_r <= reduced_carry[VA_W-1:LOW_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_valid_r <= 1'b0;
      product_valid_r <= 1'b0;
    end else begin
      capture_valid_r <= capture;
      product_valid_r <= capture_valid_r;
    end
  end

  assign o_start_valid = product_valid_r;
  assign o_start_rec   = product_rec_r;
  assign o_start_addr  = {upper_sum_r + upper_carry_r + UPPER_W'(low_carry_r), low_r};

  // Flag inconsistent fields
  logic fields_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fields_error_r <= 1'b0;
    end else begin
      fields_error_r <= take && !killed && fields_bad;
    end
  end

  always_comb begin
    o_error = '0;
    o_error[MERR_INSTR_FIELDS] = fields_error_r;
  end

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Stage valid bits and the error pulse
  localparam int UNGATED_FLOPS = 3;

  int unsigned total_flops;
  int unsigned enabled_flops;

  assign total_flops = UNGATED_FLOPS + u_capture_gate.total_flops + u_product_gate.total_flops;
  assign enabled_flops = UNGATED_FLOPS + u_capture_gate.enabled_flops
      + u_product_gate.enabled_flops;
`endif

  // Assertions
`ifndef SYNTHESIS
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_instr_ready);

  a_ready_needs_record :
  assert property (@(posedge i_clk) o_instr_ready |-> i_free_valid);

  a_alloc_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> i_instr_valid && o_instr_ready);

  a_no_alloc_of_killed_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> !i_drain_killed[i_instr.tag]);

  a_alloc_has_elements :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc |-> 32'(i_instr.vstart) < 32'(i_instr.evl));

  a_instr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_instr_valid && !o_instr_ready && !i_drain_killed[i_instr.tag] ##1 i_instr_valid
      |-> $stable(
      i_instr
  ));

  a_instr_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && !killed |-> !fields_bad);

  a_start_matches_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture |=> ##1 o_start_valid
          && o_start_addr == $past(
      i_instr.base, 2
  ) + $past(
      step, 2
  ) * VA_W'($past(
      i_instr.vstart, 2
  )));
`endif

endmodule
