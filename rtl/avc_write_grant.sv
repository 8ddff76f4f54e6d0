// Write grant and store release

module avc_write_grant
  import avc_pkg::NUM_FUS;
  import avc_pkg::VL_W;
  import avc_pkg::FIELD_W;
  import avc_pkg::GROUP_W;
  import avc_pkg::FU_LOAD;
  import avc_pkg::FU_STORE;
  import avc_pkg::vcu_tag_t;
  import avc_pkg::entry_t;
  import avc_pkg::write_req_t;
  import avc_pkg::release_t;
#(
    parameter int NUM_ENTRIES = avc_pkg::NUM_ENTRIES,
    parameter int VLEN = avc_pkg::VLEN,
    parameter int MAX_GROUPS = avc_pkg::MAX_GROUPS,
    // verilator lint_off UNUSEDPARAM
    // The element count is not used here, and stays for the common unit parameter set.
    parameter int MAX_ELEMS = avc_pkg::MAX_ELEMS
    // verilator lint_on UNUSEDPARAM
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Allocation
    input logic     i_alloc,
    input vcu_tag_t i_alloc_tag,
    // verilator lint_off UNUSEDSIGNAL
    // Only vstart is read.
    input entry_t   i_alloc_entry,
    // verilator lint_on UNUSEDSIGNAL

    // Table state
    input logic [NUM_ENTRIES-1:0] i_valid,
    input logic [NUM_ENTRIES-1:0] i_resolved,
    // verilator lint_off UNUSEDSIGNAL
    // Only the op class, segment fields, EEW and group masks are read.
    input entry_t i_entry[NUM_ENTRIES],
    // verilator lint_on UNUSEDSIGNAL
    input vcu_tag_t i_head,
    input logic [NUM_ENTRIES-1:0] i_kill_mask,
    // verilator lint_off UNUSEDSIGNAL
    // Retirement is only checked by assertions here.
    input logic i_retire,
    // verilator lint_on UNUSEDSIGNAL
    input logic i_drain,

    // Translation state
    input logic [NUM_ENTRIES-1:0] i_cleared,
    input logic [VL_W-1:0] i_frontier[NUM_ENTRIES],

    // Completed groups
    input logic [NUM_ENTRIES-1:0] i_finished,
    input logic [ MAX_GROUPS-1:0] i_done_groups[NUM_ENTRIES],

    // Stop points and the reserved slot
    input logic [NUM_ENTRIES-1:0] i_decided,
    input logic [VL_W-1:0] i_stop[NUM_ENTRIES],
    input logic i_reserved_valid,
    input vcu_tag_t i_reserved_tag,

    // Interrupt hold
    input logic i_irq_hold,
    input logic i_irq_release_hold,

    // Write requests
    input logic [NUM_FUS-1:0] i_wr_req_valid,
    input write_req_t i_wr_req[NUM_FUS],
    output logic [NUM_FUS-1:0] o_wr_grant,
    output logic [VL_W-1:0] o_wr_elem_limit[NUM_FUS],

    // Groups each entry must complete
    output logic [MAX_GROUPS-1:0] o_granted_groups[NUM_ENTRIES],
    output logic [MAX_GROUPS-1:0] o_keep_groups[NUM_ENTRIES],
    output logic [MAX_GROUPS-1:0] o_owed_groups[NUM_ENTRIES],

    // Store release
    output logic o_rel_valid,
    output release_t o_rel,
    output logic [NUM_ENTRIES-1:0] o_release_done,
    output logic [VL_W-1:0] o_release_limit[NUM_ENTRIES],
    output logic [NUM_ENTRIES-1:0] o_released,
    output logic [NUM_ENTRIES-1:0] o_wrote,

    // Protocol errors
    output logic o_err_free,
    output logic o_err_range,
    output logic o_err_done
);

  localparam int GROUP_INDEX_W = $clog2(MAX_GROUPS);
  localparam int FIELDS = 2 ** FIELD_W;
  localparam int GROUP_BYTES_LOG2 = $clog2(VLEN / 8);
  localparam int FLAT_W = 2 * FIELD_W;

  // Find the entries with no blocking entry between the head and themselves
  // Linear prefix ORs over the entries at or above the head and over all
  // entries replace the rotate by head, so the depth stays at log2(N) levels.
  function automatic logic [NUM_ENTRIES-1:0] none_older(logic [NUM_ENTRIES-1:0] block,
                                                        vcu_tag_t head);
    logic [NUM_ENTRIES-1:0] from_head;
    logic [NUM_ENTRIES-1:0] upper;
    logic [NUM_ENTRIES-1:0] upper_prefix;
    logic [NUM_ENTRIES-1:0] all_prefix;
    logic [NUM_ENTRIES-1:0] none;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      from_head[e] = vcu_tag_t'(e) >= head;
    end
    upper = block & from_head;
    upper_prefix = upper;
    all_prefix = block;
    for (int span = 1; span < NUM_ENTRIES; span = span * 2) begin
      upper_prefix = upper_prefix | (upper_prefix << span);
      all_prefix   = all_prefix | (all_prefix << span);
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic upper_before;
      logic all_before;
      upper_before = (e == 0) ? 1'b0 : upper_prefix[(e+NUM_ENTRIES-1)%NUM_ENTRIES];
      all_before = (e == 0) ? 1'b0 : all_prefix[(e+NUM_ENTRIES-1)%NUM_ENTRIES];
      none[e] = from_head[e] ? !upper_before : !(upper_prefix[NUM_ENTRIES-1] || all_before);
    end
    return none;
  endfunction

  // Per-entry state
  logic [NUM_ENTRIES-1:0] mem;
  logic [NUM_ENTRIES-1:0] store;
  logic [NUM_ENTRIES-1:0] alloc_hit;
  logic [NUM_ENTRIES-1:0] reserved_hit;
  logic [NUM_ENTRIES-1:0] mem_blocking;
  logic [NUM_ENTRIES-1:0] older_cleared;
  logic [NUM_ENTRIES-1:0] write_enable;
  logic [MAX_GROUPS-1:0] load_ready[NUM_ENTRIES];
  logic [MAX_GROUPS-1:0] below_stop[NUM_ENTRIES];
  logic [MAX_GROUPS-1:0] keep_elem_groups[NUM_ENTRIES];
  logic [MAX_GROUPS-1:0] store_ok[NUM_ENTRIES];
  logic [MAX_GROUPS-1:0] arith_ok[NUM_ENTRIES];
  logic [MAX_GROUPS-1:0] load_ok[NUM_ENTRIES];
  logic [FIELDS-1:0] field_ok[NUM_ENTRIES];

  // Request checks
  logic [NUM_FUS-1:0] req_free;
  logic [NUM_FUS-1:0] req_outside;
  logic [NUM_FUS-1:0] req_done;
  logic [MAX_GROUPS-1:0] req_flat[NUM_FUS];
  logic err_free_r;
  logic err_range_r;
  logic err_done_r;

  // Granted groups
  logic [NUM_FUS-1:0] grant_valid_r;
  vcu_tag_t grant_tag_r[NUM_FUS];
  logic [MAX_GROUPS-1:0] grant_flat_r[NUM_FUS];
  logic [MAX_GROUPS-1:0] granted_last[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] granted_enable;
  logic [MAX_GROUPS-1:0] granted_r[NUM_ENTRIES];

  // Store release
  logic [NUM_ENTRIES-1:0] release_blocking;
  logic [NUM_ENTRIES-1:0] release_older_done;
  logic [NUM_ENTRIES-1:0] release_pick;
  logic [VL_W-1:0] release_target[NUM_ENTRIES];
  logic [VL_W-1:0] release_limit_r[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] released_r;
  logic [NUM_ENTRIES-1:0] release_done;
  release_t release_nxt;
  logic rel_valid_r;
  release_t rel_r;

  // Decode the entries
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      int shift;
      logic [VL_W-1:0] full_groups;

      alloc_hit[e] = i_alloc && (i_alloc_tag == vcu_tag_t'(e));
      reserved_hit[e] = i_reserved_valid && (i_reserved_tag == vcu_tag_t'(e));
      mem[e] = (i_entry[e].op_class == FU_LOAD) || (i_entry[e].op_class == FU_STORE);
      store[e] = i_entry[e].op_class == FU_STORE;
      mem_blocking[e] = i_valid[e] && mem[e] && !i_cleared[e] && !reserved_hit[e];

      // A load group is ready when min((g + 1) * E, stop) <= F, that is when g
      // is below F / E or F has reached the stop. The stop is evl until a
      // decision, so a cleared load has all its groups.
      shift = GROUP_BYTES_LOG2 - int'(i_entry[e].eew);
      if (shift < 0) shift = 0;
      full_groups = i_frontier[e] >> shift;
      for (int g = 0; g < MAX_GROUPS; g++) begin
        load_ready[e][g] = (full_groups > VL_W'(g)) || (i_frontier[e] >= i_stop[e]);
        below_stop[e][g] = (VL_W'(g) << shift) < i_stop[e];
      end
      keep_elem_groups[e] = i_decided[e] ? below_stop[e] : '1;

      for (int f = 0; f < FIELDS; f++) begin
        field_ok[e][f] = FIELD_W'(f) <= i_entry[e].nf_m1;
      end
    end
  end

  // Find the write-enabled entries
  // The reserved entry is older than every table entry although the head has
  // moved past it, so it is taken out of the age order. It is write-enabled
  // on its own, and while it is held no table entry is granted anything, not
  // even by the store unit. An entry that has completed every group it owes
  // gets no grant, so nothing is granted to an entry in its retire cycle.
  always_comb begin
    older_cleared = reserved_hit |
        (none_older(mem_blocking, i_head) & ~{NUM_ENTRIES{i_reserved_valid}});
    write_enable = i_valid & i_resolved & older_cleared;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic [MAX_GROUPS-1:0] groups;
      groups = i_entry[e].elem_group_mask[MAX_GROUPS-1:0] & keep_elem_groups[e] &
          {MAX_GROUPS{!i_finished[e]}};
      store_ok[e] = (i_valid[e] && (!i_reserved_valid || reserved_hit[e])) ? groups : '0;
      arith_ok[e] = write_enable[e] ? groups : '0;
      load_ok[e] = arith_ok[e] & load_ready[e];
    end
  end

  // Answer each request
  always_comb begin
    for (int f = 0; f < NUM_FUS; f++) begin
      logic [MAX_GROUPS-1:0] group_ok;
      logic [MAX_GROUPS-1:0] group_in;
      logic [MAX_GROUPS-1:0] group_done;
      logic [FIELDS-1:0] fields;
      logic [FIELD_W-1:0] nf_m1;
      logic entry_valid;
      logic group_exists;
      logic [GROUP_INDEX_W-1:0] group;
      logic [FLAT_W-1:0] flat;

      group_ok = '0;
      group_in = '0;
      group_done = '0;
      fields = '0;
      nf_m1 = '0;
      entry_valid = 1'b0;
      o_wr_elem_limit[f] = '0;
      // Select with a one-hot AND-OR, which keeps the tag to grant path short
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        logic hit;
        hit = i_wr_req[f].tag == vcu_tag_t'(e);
        if (f == int'(FU_LOAD)) begin
          group_ok = group_ok | ({MAX_GROUPS{hit}} & load_ok[e]);
        end else if (f == int'(FU_STORE)) begin
          group_ok = group_ok | ({MAX_GROUPS{hit}} & store_ok[e]);
        end else begin
          group_ok = group_ok | ({MAX_GROUPS{hit}} & arith_ok[e]);
        end
        group_in = group_in | ({MAX_GROUPS{hit}} & i_entry[e].elem_group_mask[MAX_GROUPS-1:0]);
        group_done = group_done |
            ({MAX_GROUPS{hit}} & i_done_groups[e] & i_entry[e].group_mask[MAX_GROUPS-1:0]);
        fields = fields | ({FIELDS{hit}} & field_ok[e]);
        nf_m1 = nf_m1 | ({FIELD_W{hit}} & i_entry[e].nf_m1);
        entry_valid = entry_valid | (hit & i_valid[e]);
        o_wr_elem_limit[f] = o_wr_elem_limit[f] | ({VL_W{hit}} & i_stop[e]);
      end

      // Group numbers past MAX_GROUPS exist only in the reduced build
      group = i_wr_req[f].group[GROUP_INDEX_W-1:0];
      group_exists = {1'b0, i_wr_req[f].group} < (GROUP_W + 1)'(MAX_GROUPS);
      o_wr_grant[f] = i_wr_req_valid[f] && group_exists && group_ok[group] &&
          fields[i_wr_req[f].field] && !i_irq_hold;
      req_free[f] = i_wr_req_valid[f] && !entry_valid;
      req_outside[f] = i_wr_req_valid[f] && entry_valid &&
          !(group_exists && group_in[group] && fields[i_wr_req[f].field]);

      // Number the group as g * nf + field
      flat = FLAT_W'(i_wr_req[f].group * nf_m1) + FLAT_W'(i_wr_req[f].group) +
          FLAT_W'(i_wr_req[f].field);
      for (int g = 0; g < MAX_GROUPS; g++) begin
        req_flat[f][g] = flat == FLAT_W'(g);
      end

      // Flag a request for a group that has completed
      req_done[f] = i_wr_req_valid[f] && entry_valid && !req_outside[f] &&
          ((req_flat[f] & group_done) != '0);
    end
  end

  // Register the error pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_free_r  <= 1'b0;
      err_range_r <= 1'b0;
      err_done_r  <= 1'b0;
    end else begin
      err_free_r  <= |req_free && !i_drain;
      err_range_r <= |req_outside;
      err_done_r  <= |req_done;
    end
  end

  assign o_err_free  = err_free_r;
  assign o_err_range = err_range_r;
  assign o_err_done  = err_done_r;

  // Register the grants
  // The bank is written one cycle later to keep the request path short, and
  // the registered grants are merged into the outputs meanwhile.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_valid_r <= '0;
    end else begin
      grant_valid_r <= o_wr_grant;
    end
  end

  // Capture every valid request, granted or not, because grant_valid_r
  // qualifies the fields. The gate enable then stays off the grant path.
  for (genvar f = 0; f < NUM_FUS; f++) begin : gen_grant
    logic gclk;
    vcu_tag_t tag;
    logic [MAX_GROUPS-1:0] flat;

    avc_clock_gate #(
        .FLOPS($bits(vcu_tag_t) + MAX_GROUPS)
    ) u_grant_gate (
        .i_clk    (i_clk),
        .i_enable (i_wr_req_valid[f]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    always_ff @(posedge gclk) begin
      tag  <= i_wr_req[f].tag;
      flat <= req_flat[f];
    end

    assign grant_tag_r[f]  = tag;
    assign grant_flat_r[f] = flat;
  end

  // Gather last cycle's grants per entry
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      granted_last[e] = '0;
      for (int f = 0; f < NUM_FUS; f++) begin
        if (grant_valid_r[f] && (grant_tag_r[f] == vcu_tag_t'(e))) begin
          granted_last[e] = granted_last[e] | grant_flat_r[f];
        end
      end
    end
  end

  // Store the granted groups of every entry
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_granted
    logic gclk;
    logic [MAX_GROUPS-1:0] groups;

    avc_clock_gate #(
        .FLOPS(MAX_GROUPS)
    ) u_granted_gate (
        .i_clk    (i_clk),
        .i_enable (granted_enable[e]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    assign granted_enable[e] = alloc_hit[e] || (granted_last[e] != '0);

    always_ff @(posedge gclk) begin
      groups <= alloc_hit[e] ? '0 : groups | granted_last[e];
    end

    assign granted_r[e] = groups;
  end

  // Build the owed groups
  // Element group g of a segment access covers flat groups g * nf to
  // g * nf + nf - 1, so each flat group takes the stop test of g.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic [MAX_GROUPS-1:0] below_flat;
      below_flat = '0;
      for (int nf = 1; nf <= FIELDS; nf++) begin
        if (i_entry[e].nf_m1 == FIELD_W'(nf - 1)) begin
          for (int g = 0; g < MAX_GROUPS; g++) begin
            below_flat[g] = below_stop[e][g/nf];
          end
        end
      end
      o_granted_groups[e] = granted_r[e] | granted_last[e];
      o_keep_groups[e] = i_entry[e].group_mask[MAX_GROUPS-1:0] & (i_decided[e] ? below_flat : '1);
      o_owed_groups[e] = o_keep_groups[e] | o_granted_groups[e];
    end
  end

  // Find the release target and the stores that have reached the stop
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      release_target[e] = (i_frontier[e] < i_stop[e]) ? i_frontier[e] : i_stop[e];
      release_done[e]   = !(i_valid[e] && store[e]) || (release_limit_r[e] >= i_stop[e]);
    end
  end

  // Pick the store to release
  // Stores release in age order, so an older store that has not released
  // every element blocks the younger ones like an uncleared memory entry.
  // At most one store can then be picked.
  always_comb begin
    release_blocking = mem_blocking | (i_valid & store & ~release_done & ~reserved_hit);
    release_older_done = reserved_hit |
        (none_older(release_blocking, i_head) & ~{NUM_ENTRIES{i_reserved_valid}});
    release_nxt = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      release_pick[e] = i_valid[e] && store[e] && i_resolved[e] && !release_done[e] &&
          release_older_done[e] && (release_target[e] > release_limit_r[e]) && !i_kill_mask[e] &&
          !i_irq_release_hold;
      if (release_pick[e]) begin
        release_nxt.tag   = vcu_tag_t'(e);
        release_nxt.limit = release_target[e];
      end
    end
  end

  // Track the release limit of every store
  // Every entry starts at its vstart, and the flag records a store's first
  // release. A slot is never picked in its dispatch cycle, so the pick alone
  // sets or clears the flag.
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_release
    logic gclk;
    logic [VL_W-1:0] limit;
    logic released;

    avc_clock_gate #(
        .FLOPS(VL_W + 1)
    ) u_release_gate (
        .i_clk    (i_clk),
        .i_enable (alloc_hit[e] || release_pick[e]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    always_ff @(posedge gclk) begin
      if (alloc_hit[e]) begin
        limit <= VL_W'(i_alloc_entry.vstart);
      end else begin
        limit <= release_target[e];
      end
      released <= release_pick[e];
    end

    assign release_limit_r[e] = limit;
    assign released_r[e] = released;
  end

  assign o_release_done = release_done;
  assign o_release_limit = release_limit_r;
  assign o_released = released_r;

  // Register the release update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r <= 1'b0;
    end else begin
      rel_valid_r <= |release_pick;
    end
  end

  logic rel_gclk;

  avc_clock_gate #(
      .FLOPS($bits(release_t))
  ) u_rel_gate (
      .i_clk    (i_clk),
      .i_enable (|release_pick),
      .i_test_en(i_test_en),
      .o_gclk   (rel_gclk)
  );

  always_ff @(posedge rel_gclk) begin
    rel_r <= release_nxt;
  end

  assign o_rel_valid = rel_valid_r;
  assign o_rel = rel_r;

  // Mark the entries that write in this cycle
  // A store writes when its release update goes out, and any other entry in
  // the cycle after a grant. Store data grants change no architectural state.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      o_wrote[e] = store[e] ? (rel_valid_r && (rel_r.tag == vcu_tag_t'(e))) :
          (granted_last[e] != '0);
    end
  end

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Error pulses, grant valids and the release valid
  localparam int UNGATED_FLOPS = 4 + NUM_FUS;

  int unsigned total_flops;
  int unsigned enabled_flops;
  int unsigned entry_total[NUM_ENTRIES];
  int unsigned entry_enabled[NUM_ENTRIES];
  int unsigned port_total[NUM_FUS];
  int unsigned port_enabled[NUM_FUS];

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_entry_count
    assign entry_total[e] = gen_granted[e].u_granted_gate.total_flops +
        gen_release[e].u_release_gate.total_flops;
    assign entry_enabled[e] = gen_granted[e].u_granted_gate.enabled_flops +
        gen_release[e].u_release_gate.enabled_flops;
  end

  for (genvar f = 0; f < NUM_FUS; f++) begin : gen_port_count
    assign port_total[f]   = gen_grant[f].u_grant_gate.total_flops;
    assign port_enabled[f] = gen_grant[f].u_grant_gate.enabled_flops;
  end

  always_comb begin
    total_flops   = UNGATED_FLOPS + u_rel_gate.total_flops;
    enabled_flops = UNGATED_FLOPS + u_rel_gate.enabled_flops;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      total_flops += entry_total[e];
      enabled_flops += entry_enabled[e];
    end
    for (int f = 0; f < NUM_FUS; f++) begin
      total_flops += port_total[f];
      enabled_flops += port_enabled[f];
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
  localparam int ENTRY_W = $clog2(NUM_ENTRIES);

  logic [NUM_ENTRIES-1:0] head_hit;
  logic [NUM_ENTRIES-1:0] retire_hit;
  logic [ENTRY_W-1:0] req_entry[NUM_FUS];

  // The reserved entry retires before any table entry
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      head_hit[e] = i_head == vcu_tag_t'(e);
    end
    retire_hit = i_reserved_valid ? reserved_hit : head_hit;
    for (int f = 0; f < NUM_FUS; f++) begin
      req_entry[f] = i_wr_req[f].tag[ENTRY_W-1:0];
    end
  end

  a_one_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(release_pick));

  a_release_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_rel_valid, o_wr_grant, o_err_free, o_err_range, o_err_done}
  ) && (!o_rel_valid || !$isunknown(
      o_rel
  )));

  a_store_retires_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> |(retire_hit & release_done));

  a_hold_blocks_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_irq_hold || i_irq_release_hold |-> release_pick == '0);

  a_reserved_blocks_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserved_valid |->
      !(|(release_pick & ~reserved_hit)));

  for (genvar f = 0; f < NUM_FUS; f++) begin : gen_request_assert
    a_grant_valid_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_grant[f] |-> !req_free[f] &&
        !req_outside[f]);

    a_grant_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_grant[f] |->
        !(|(req_flat[f] & o_granted_groups[req_entry[f]])));

    a_grant_below_stop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_grant[f] |->
        !i_decided[req_entry[f]] || below_stop[req_entry[f]][i_wr_req[f].group[GROUP_INDEX_W-1:0]]);

    a_hold_blocks_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_irq_hold |-> !o_wr_grant[f]);

    a_no_grant_retiring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_grant[f] && i_retire |->
        !retire_hit[req_entry[f]]);

    a_reserved_blocks_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_grant[f] && i_reserved_valid |->
        i_wr_req[f].tag == i_reserved_tag);

    if (f != int'(FU_STORE)) begin : gen_held
      a_grant_write_enabled :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_grant[f] |->
          |(write_enable & (NUM_ENTRIES'(1) << i_wr_req[f].tag)));
    end
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_entry_assert
    a_release_below_stop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] && store[e] |->
        release_limit_r[e] <= i_stop[e] || !i_decided[e]);

    a_released_above_vstart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] |->
        released_r[e] == (release_limit_r[e] > VL_W'(i_entry[e].vstart)));

    a_owed_within_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] |->
        (o_owed_groups[e] & ~i_entry[e].group_mask[MAX_GROUPS-1:0]) == '0);
  end

  // Protocol errors from the functional units
  a_request_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|req_free && !i_drain));

  a_request_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|req_outside));

  a_request_not_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|req_done));
`endif

endmodule
