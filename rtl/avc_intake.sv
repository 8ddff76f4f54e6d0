// Dispatch intake

module avc_intake
  import avc_pkg::*;
// The size parameters shadow the package sizes that give their defaults.
/* verilator lint_off VARHIDDEN */
#(
    parameter int NUM_ENTRIES = avc_pkg::NUM_ENTRIES,
    parameter int VLEN = avc_pkg::VLEN,
    parameter int MAX_GROUPS = avc_pkg::MAX_GROUPS,
    parameter int MAX_ELEMS = avc_pkg::MAX_ELEMS
)
/* verilator lint_on VARHIDDEN */
(
    input logic i_clk,
    input logic i_rst_n,
    // Every unit takes the scan enable, and this one has no clock gate.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_test_en,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic      i_disp_valid,
    input  dispatch_t i_disp,
    output logic      o_disp_ready,
    output vcu_tag_t  o_disp_tag,

    input logic     i_full,
    input vcu_tag_t i_tail,
    input logic     i_retire,
    input logic     i_drain,

    input logic [  NUM_FUS-1:0] i_fu_running,
    input logic [NUM_LANES-1:0] i_lane_running,

    output logic     o_alloc,
    output vcu_tag_t o_alloc_tag,
    output entry_t   o_alloc_entry,

    output logic [ERR_W-1:0] o_error
);

  localparam int ENTRY_BITS = $clog2(NUM_ENTRIES);
  localparam int GROUP_LOG2_E8 = $clog2(VLEN) - 3;
  localparam int LANE_SIZE = VLEN / NUM_LANES;
  localparam int FLAT_W = 2 * FIELD_W;

  if (NUM_ENTRIES != 2 ** ENTRY_BITS || NUM_ENTRIES > 2 ** TAG_W) begin : g_bad_entries
    $error("NUM_ENTRIES must be a power of two that fits vcu_tag_t");
  end
  if (MAX_GROUPS > avc_pkg::MAX_GROUPS || MAX_ELEMS > avc_pkg::MAX_ELEMS) begin : g_bad_size
    $error("MAX_GROUPS and MAX_ELEMS cannot exceed the package sizes");
  end

  // Convert EEW to a group shift
  // An EEW wider than VLEN / 8 (only in the VLEN = 32 proof build) counts one element a group.
  function automatic logic [VL_W-1:0] group_shift(eew_e eew);
    int amount;
    amount = GROUP_LOG2_E8 - int'(eew);
    if (amount < 0) amount = 0;
    return VL_W'(amount);
  endfunction

  // Find the length at which a lane wakes
  function automatic logic [VL_W-1:0] lane_threshold(int lane, eew_e eew);
    return VL_W'((lane * LANE_SIZE) >> (3 + int'(eew)));
  endfunction

  logic is_memory;
  logic [FIELD_W-1:0] nf_m1;
  logic is_segment;

  assign is_memory = (i_disp.op_class == FU_LOAD) || (i_disp.op_class == FU_STORE);
  assign nf_m1 = is_memory ? i_disp.nf_m1 : '0;
  assign is_segment = nf_m1 != '0;

  // Find the element group range
  logic [VL_W-1:0] shift;
  logic [VL_W-1:0] vstart_wide;
  logic [VL_W-1:0] evl_last;
  logic has_elems;
  logic has_groups;
  // verilator lint_off UNUSEDSIGNAL
  // Only the assertions read the bits above the segment field.
  logic [VL_W-1:0] last_group;
  // verilator lint_on UNUSEDSIGNAL

  assign shift = group_shift(i_disp.eew);
  assign vstart_wide = VL_W'(i_disp.vstart);
  assign evl_last = i_disp.evl - VL_W'(1);
  assign has_elems = vstart_wide < i_disp.evl;
  assign has_groups = has_elems || (i_disp.group_mode == GRP_SCALAR);
  assign last_group = (i_disp.group_mode == GRP_RANGE) ? evl_last >> shift : '0;

  // Find the last segment group g * nf + field
  // Only the range error reads it, one cycle late.
  logic [FIELD_W-1:0] last_short;
  logic [ FLAT_W-1:0] last_flat;

  assign last_short = last_group[FIELD_W-1:0];
  assign last_flat  = FLAT_W'(last_short * nf_m1) + FLAT_W'(last_short) + FLAT_W'(nf_m1);

  // Build the group masks
  // A segment group g * nf + field belongs to the entry when its element
  // group g does, so each group reads the element group mask at its index
  // divided by nf, a constant for each field count. No product then sits on
  // the path from the dispatch port to the stored masks.
  logic [MAX_GROUPS-1:0] group_mask;
  logic [MAX_GROUPS-1:0] elem_group_mask;

  // Compare vstart and evl with constants, one pair for each EEW, because
  // g >= vstart / E is vstart < (g + 1) * E and g <= (evl - 1) / E is
  // evl > g * E. Only the single-group modes use group 0 alone.
  always_comb begin
    for (int group = 0; group < MAX_GROUPS; group++) begin
      logic [3:0] in_range;
      for (int width = 0; width < 4; width++) begin
        int elems;
        elems = 1 << int'(group_shift(eew_e'(width)));
        in_range[width] = (vstart_wide < VL_W'((group + 1) * elems))
            && (i_disp.evl > VL_W'(group * elems));
      end
      if (i_disp.group_mode == GRP_RANGE) begin
        elem_group_mask[group] = has_groups && in_range[i_disp.eew];
      end else begin
        elem_group_mask[group] = has_groups && (group == 0);
      end
    end
    for (int group = 0; group < MAX_GROUPS; group++) begin
      group_mask[group] = elem_group_mask[group];
      for (int fields = 2; fields <= 2 ** FIELD_W; fields++) begin
        if (nf_m1 == FIELD_W'(fields - 1)) group_mask[group] = elem_group_mask[group/fields];
      end
    end
  end

  // Build the lane mask from the widest EEW
  // The widest EEW is kept as a thermometer over the three EEWs, and each lane
  // takes the OR of its compares at every EEW the thermometer reaches, which
  // equals the compare at the widest one because a wider EEW only lowers the
  // threshold. No max or mux then sits on the path to o_disp_ready.
  logic [3:0] wide_at_least;
  logic [3:0][NUM_LANES-1:0] above;
  logic [NUM_LANES-1:0] lane_mask;

  always_comb begin
    for (int width = 0; width < 4; width++) begin
      wide_at_least[width] = (int'(i_disp.eew) >= width) || (int'(i_disp.src_eew) >= width)
          || (int'(i_disp.idx_eew) >= width);
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int width = 0; width < 4; width++) begin
        above[width][lane] = i_disp.evl > lane_threshold(lane, eew_e'(width));
      end
    end
  end

  // Keep lane 0 for scalar results, which read element 0 whatever evl is
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_mask[lane] = i_disp.op_class == FU_PERM;
      for (int width = 0; width < 4; width++) begin
        lane_mask[lane] = lane_mask[lane] || (wide_at_least[width] && above[width][lane]);
      end
    end
    if (i_disp.group_mode == GRP_SCALAR) lane_mask[0] = 1'b1;
  end

  // Accept dispatch
  // In a full table the tail sits on the one slot that can retire, which is
  // the head or, while it is held, the reserved slot. The FU and lanes of the
  // presented instruction must have their clocks running.
  logic [2**$bits(op_class_e)-1:0] class_running;
  logic fu_ok;
  logic clocks_running;

  // Look up the FU clock with the class bits as mux selects
  // A decode of the class is shared with loads of many register inputs, so
  // it is kept off this path. Classes without an FU read as running.
  assign class_running = {{(2 ** $bits(op_class_e) - NUM_FUS) {1'b1}}, i_fu_running};
  assign fu_ok = class_running[i_disp.op_class];

  // Check the lanes at each EEW the thermometer reaches
  // This repeats the lane mask in a form that meets the running lanes early,
  // because the stored lane mask has a large load.
  logic [3:0] width_lanes_ok;
  logic lanes_ok;

  always_comb begin
    for (int width = 0; width < 4; width++) begin
      width_lanes_ok[width] = !wide_at_least[width] || ((above[width] & ~i_lane_running) == '0);
    end
    lanes_ok = (&width_lanes_ok) && ((i_disp.op_class != FU_PERM) || (&i_lane_running))
        && ((i_disp.group_mode != GRP_SCALAR) || i_lane_running[0]);
  end

  assign clocks_running = fu_ok && lanes_ok;
  assign o_disp_ready = i_rst_n && !i_drain && (!i_full || i_retire) && clocks_running;
  assign o_disp_tag = i_tail;
  assign o_alloc = i_disp_valid && o_disp_ready;
  assign o_alloc_tag = i_tail;

  // Assemble the entry
  always_comb begin
    o_alloc_entry = '0;
    o_alloc_entry.stag = i_disp.stag;
    o_alloc_entry.op_class = i_disp.op_class;
    o_alloc_entry.mem_mode = i_disp.mem_mode;
    o_alloc_entry.nf_m1 = nf_m1;
    o_alloc_entry.eew = i_disp.eew;
    o_alloc_entry.vl = i_disp.vl;
    o_alloc_entry.evl = i_disp.evl;
    o_alloc_entry.vstart = i_disp.vstart;
    o_alloc_entry.group_mask[MAX_GROUPS-1:0] = group_mask;
    o_alloc_entry.elem_group_mask[MAX_GROUPS-1:0] = elem_group_mask;
    o_alloc_entry.lane_mask = lane_mask;
    o_alloc_entry.no_stop = i_disp.no_stop;
    o_alloc_entry.flag_fp = i_disp.flag_fp;
    o_alloc_entry.flag_sat = i_disp.flag_sat;
    o_alloc_entry.chain_valid = i_disp.chain_valid;
    o_alloc_entry.chain_tag = i_disp.chain_tag;
  end

  // Flag a reduction with nonzero vstart
  logic reduce_vstart;
  logic reduce_vstart_r;

  assign reduce_vstart = o_alloc && i_disp.no_stop && (i_disp.group_mode == GRP_SINGLE)
      && (i_disp.vstart != '0);

  // Flag a segment access that tracks more groups than an entry holds
  logic segment_range;
  logic segment_range_r;

  assign segment_range = o_alloc && is_segment && has_groups
      && ((last_group > VL_W'(MAX_GROUPS - 1)) || (VL_W'(last_flat) > VL_W'(MAX_GROUPS - 1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reduce_vstart_r <= 1'b0;
      segment_range_r <= 1'b0;
    end else begin
      reduce_vstart_r <= reduce_vstart;
      segment_range_r <= segment_range;
    end
  end

  always_comb begin
    o_error = '0;
    o_error[ERR_REDUCE_VSTART] = reduce_vstart_r;
    o_error[ERR_SEGMENT_RANGE] = segment_range_r;
  end

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Error pulses
  localparam int UNGATED_FLOPS = 2;

  int unsigned total_flops;
  int unsigned enabled_flops;

  assign total_flops   = UNGATED_FLOPS;
  assign enabled_flops = UNGATED_FLOPS;
`endif

  // Assertions
`ifndef SYNTHESIS
  logic [VL_W-1:0] first_group;
  logic [MAX_GROUPS-1:0] range_mask;

  // Find the element group range by division
  always_comb begin
    first_group = (i_disp.group_mode == GRP_RANGE) ? vstart_wide >> shift : '0;
    for (int group = 0; group < MAX_GROUPS; group++) begin
      range_mask[group] = has_groups && (VL_W'(group) >= first_group) && (VL_W'(group) <= last_group);
    end
  end

  logic [NUM_FUS-1:0] fu_mask;

  always_comb begin
    for (int f = 0; f < NUM_FUS; f++) begin
      fu_mask[f] = i_disp.op_class == op_class_e'(f);
    end
  end

  a_fu_lookup_matches_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_disp.op_class
  ) |-> fu_ok == ((fu_mask & ~i_fu_running) == '0));

  a_dispatch_clocks_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> clocks_running);

  a_lane_check_matches_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_disp
  ) |-> lanes_ok == ((lane_mask & ~i_lane_running) == '0));

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_disp_ready);

  a_drain_holds_dispatch :
  assert property (@(posedge i_clk) i_drain |-> !o_disp_ready && !o_alloc);

  a_alloc_handshake :
  assert property (@(posedge i_clk) o_alloc == (i_disp_valid && o_disp_ready));

  a_tail_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> 32'(i_tail) < NUM_ENTRIES);

  a_group_mode_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> i_disp.group_mode != 2'd3);

  a_lengths_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc |-> 32'(i_disp.evl) <= MAX_ELEMS && 32'(i_disp.vl) <= MAX_ELEMS);

  a_fields_only_on_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc && !is_memory |-> i_disp.nf_m1 == '0);

  a_group_mask_matches_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_disp
  ) |-> range_mask == elem_group_mask);

  a_groups_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc && has_groups |-> 32'(is_segment ? VL_W'(last_flat) : last_group) < MAX_GROUPS);

  a_segment_groups_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc && has_groups && is_segment |-> 32'(last_group) < 2 ** FIELD_W);

  a_chain_tag_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc && i_disp.chain_valid |-> 32'(i_disp.chain_tag) < NUM_ENTRIES);

  a_reduce_vstart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !reduce_vstart);

  a_segment_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !segment_range);

`endif

endmodule
