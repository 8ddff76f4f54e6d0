// Completion tracker

module avc_completion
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
    input logic i_test_en,

    input logic     i_alloc,
    input vcu_tag_t i_alloc_tag,
    // Only the group mask and chaining fields of the decoded entry are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input entry_t   i_alloc_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic     [NUM_ENTRIES-1:0] i_valid,
    input entry_t                     i_entry     [NUM_ENTRIES],
    input logic                       i_retire,
    input vcu_tag_t                   i_retire_tag,
    input logic     [NUM_ENTRIES-1:0] i_kill_mask,
    input logic                       i_drain,

    input logic [NUM_ENTRIES-1:0] i_decided,
    input logic [ MAX_GROUPS-1:0] i_owed_groups[NUM_ENTRIES],

    input logic      [NUM_FUS-1:0] i_cpl_valid,
    input complete_t               i_cpl      [NUM_FUS],

    output logic [ MAX_GROUPS-1:0] o_done_groups [NUM_ENTRIES],
    output logic [NUM_ENTRIES-1:0] o_finished,
    output logic [NUM_ENTRIES-1:0] o_chain_live,
    output logic [ MAX_GROUPS-1:0] o_chain_groups[NUM_ENTRIES],

    output logic [ERR_W-1:0] o_error
);

  localparam int ENTRY_BITS = $clog2(NUM_ENTRIES);
  localparam int FIELDS = 2 ** FIELD_W;

  typedef logic [ENTRY_BITS-1:0] index_t;
  typedef logic [MAX_GROUPS-1:0] groups_t;

  if (NUM_ENTRIES != 2 ** ENTRY_BITS || NUM_ENTRIES > 2 ** TAG_W) begin : g_bad_entries
    $error("NUM_ENTRIES must be a power of two that fits vcu_tag_t");
  end
  if (VLEN < 32 || MAX_GROUPS > avc_pkg::MAX_GROUPS || MAX_ELEMS > avc_pkg::MAX_ELEMS)
  begin : g_bad_size
    $error("VLEN, MAX_GROUPS or MAX_ELEMS out of range");
  end

  groups_t done_r[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] live_r;
  logic [NUM_ENTRIES-1:0] live_nxt;

  index_t alloc_index;
  index_t retire_index;

  assign alloc_index  = i_alloc_tag[ENTRY_BITS-1:0];
  assign retire_index = i_retire_tag[ENTRY_BITS-1:0];

  // Check each report against its entry
  // The whole tag must name an entry, as in every other unit. A tag past the
  // last entry exists only in a reduced build and is read as a free entry.
  index_t report_index[NUM_FUS];
  logic [NUM_FUS-1:0] report_named;
  groups_t report_bit[NUM_FUS];
  logic [NUM_FUS-1:0] report_free;
  logic [NUM_FUS-1:0] report_range;
  logic [NUM_FUS-1:0] report_dup;
  logic [NUM_FUS-1:0] report_accept;

  always_comb begin
    for (int port = 0; port < NUM_FUS; port++) begin
      logic [FIELD_W-1:0] target_nf_m1;
      groups_t candidates[FIELDS];
      groups_t target_mask;
      logic in_range;
      logic same_earlier;

      report_index[port] = i_cpl[port].tag[ENTRY_BITS-1:0];
      report_named[port] = 32'(i_cpl[port].tag) < NUM_ENTRIES;
      target_nf_m1 = i_entry[report_index[port]].nf_m1;
      target_mask = i_entry[report_index[port]].group_mask[MAX_GROUPS-1:0];

      // Decode for every field count while the entry's own count is looked up
      for (int nf = 0; nf < FIELDS; nf++) begin
        candidates[nf] = groups_t'(flat_decode(i_cpl[port].group, i_cpl[port].field, FIELD_W'(nf)));
      end
      report_bit[port] = candidates[target_nf_m1];

      in_range = (i_cpl[port].field <= target_nf_m1) && ((report_bit[port] & target_mask) != '0);

      // Count a repeat of an earlier port in the same cycle as a duplicate
      same_earlier = 1'b0;
      for (int earlier = 0; earlier < port; earlier++) begin
        if (i_cpl_valid[earlier] && (i_cpl[earlier].tag == i_cpl[port].tag)
            && (i_cpl[earlier].group == i_cpl[port].group)
            && (i_cpl[earlier].field == i_cpl[port].field)) begin
          same_earlier = 1'b1;
        end
      end

      report_free[port] = i_cpl_valid[port] && !(report_named[port] && i_valid[report_index[port]]);
      report_range[port] = i_cpl_valid[port] && report_named[port] && i_valid[report_index[port]]
          && !in_range;
      report_dup[port] = i_cpl_valid[port] && report_named[port] && i_valid[report_index[port]]
          && in_range && (((report_bit[port] & done_r[report_index[port]]) != '0) || same_earlier);
      report_accept[port] = i_rst_n && i_cpl_valid[port] && report_named[port]
          && i_valid[report_index[port]] && (i_cpl[port].field <= target_nf_m1);
    end
  end

  // Gather accepted reports per entry
  // Duplicates and groups outside the entry are not filtered out here, to keep
  // those checks off the bitmap's write path. A duplicate sets a bit that is
  // already set, and a group outside the entry sets a bit that reads as done
  // anyway. The field must be checked, because a field past the entry's count
  // would alias another group.
  logic [NUM_ENTRIES-1:0] alloc_onehot;
  logic [NUM_ENTRIES-1:0] report_hit;
  groups_t report_set[NUM_ENTRIES];

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      alloc_onehot[entry] = i_alloc && (alloc_index == index_t'(entry));
      report_hit[entry]   = 1'b0;
      report_set[entry]   = '0;
      for (int port = 0; port < NUM_FUS; port++) begin
        if (report_accept[port] && (report_index[port] == index_t'(entry))) begin
          report_hit[entry] = 1'b1;
          report_set[entry] = report_set[entry] | report_bit[port];
        end
      end
    end
  end

  // Store the completed-group bitmaps
  // Dispatch clears the bitmap, and groups outside the entry are read as done from
  // the op table's stored group mask, which keeps the dispatch decode off the
  // bitmap's write path.
  for (genvar entry = 0; entry < NUM_ENTRIES; entry++) begin : g_done
    logic done_clk;
    groups_t stored_r;

    avc_clock_gate #(
        .FLOPS(MAX_GROUPS)
    ) u_gate (
        .i_clk    (i_clk),
        .i_enable (alloc_onehot[entry] || report_hit[entry]),
        .i_test_en(i_test_en),
        .o_gclk   (done_clk)
    );

    always_ff @(posedge done_clk) begin
      if (alloc_onehot[entry]) begin
        stored_r <= '0;
      end else begin
        stored_r <= stored_r | report_set[entry];
      end
    end

    assign done_r[entry] = stored_r;
  end

  // Track chaining producers
  index_t alloc_producer;
  logic alloc_live;
  logic [NUM_ENTRIES-1:0] producer_leaves;

  assign alloc_producer = i_alloc_entry.chain_tag[ENTRY_BITS-1:0];
  assign alloc_live = i_alloc_entry.chain_valid && i_valid[alloc_producer]
      && !(i_retire && (retire_index == alloc_producer)) && !i_kill_mask[alloc_producer];

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      index_t producer;
      producer = i_entry[entry].chain_tag[ENTRY_BITS-1:0];
      producer_leaves[entry] = (i_retire && (retire_index == producer)) || i_kill_mask[producer];
      if (alloc_onehot[entry]) begin
        live_nxt[entry] = alloc_live;
      end else begin
        live_nxt[entry] = live_r[entry] && i_valid[entry] && !producer_leaves[entry];
      end
    end
    live_nxt = live_nxt & ~i_kill_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= live_nxt;
    end
  end

  // Register error pulses
  // Reports for free entries are expected inside a drain window and are dropped without an error.
  logic report_free_r;
  logic report_range_r;
  logic report_dup_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_free_r  <= 1'b0;
      report_range_r <= 1'b0;
      report_dup_r   <= 1'b0;
    end else begin
      report_free_r  <= (report_free != '0) && !i_drain;
      report_range_r <= report_range != '0;
      report_dup_r   <= report_dup != '0;
    end
  end

  always_comb begin
    o_error = '0;
    o_error[ERR_REPORT_FREE] = report_free_r;
    o_error[ERR_GROUP_RANGE] = report_range_r;
    o_error[ERR_DUP_COMPLETE] = report_dup_r;
  end

  // Drive outputs
  // A decided entry is finished once its owed groups have completed. Every
  // other entry waits for all of its groups, whatever the owed set says.
  groups_t done_or_outside[NUM_ENTRIES];

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      done_or_outside[entry] = done_r[entry] | ~i_entry[entry].group_mask[MAX_GROUPS-1:0];
    end
  end

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      groups_t waived;
      waived = i_decided[entry] ? ~i_owed_groups[entry] : '0;
      o_done_groups[entry] = done_or_outside[entry];
      o_finished[entry] = i_valid[entry] && (&(done_or_outside[entry] | waived));
      o_chain_live[entry] = i_valid[entry] && live_r[entry];
      if (!i_valid[entry]) begin
        o_chain_groups[entry] = '0;
      end else if (live_r[entry]) begin
        o_chain_groups[entry] = done_or_outside[i_entry[entry].chain_tag[ENTRY_BITS-1:0]];
      end else begin
        o_chain_groups[entry] = '1;
      end
    end
  end

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Chaining live bits and the error pulses
  localparam int UNGATED_FLOPS = NUM_ENTRIES + 3;

  int unsigned total_flops;
  int unsigned enabled_flops;
  int unsigned entry_total[NUM_ENTRIES];
  int unsigned entry_enabled[NUM_ENTRIES];

  for (genvar entry = 0; entry < NUM_ENTRIES; entry++) begin : g_entry_count
    assign entry_total[entry]   = g_done[entry].u_gate.total_flops;
    assign entry_enabled[entry] = g_done[entry].u_gate.enabled_flops;
  end

  always_comb begin
    total_flops   = UNGATED_FLOPS;
    enabled_flops = UNGATED_FLOPS;
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      total_flops += entry_total[entry];
      enabled_flops += entry_enabled[entry];
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS

  a_report_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_free == '0 || i_drain);

  a_group_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_range == '0);

  a_dup_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_dup == '0);

  logic [NUM_ENTRIES-1:0] report_fresh;

  always_comb begin
    report_fresh = '0;
    for (int port = 0; port < NUM_FUS; port++) begin
      if (report_accept[port] && !report_range[port] && !report_dup[port]) begin
        report_fresh[report_index[port]] = 1'b1;
      end
    end
  end

  a_report_not_retiring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> !report_fresh[retire_index]);

  logic [NUM_ENTRIES-1:0] live_orphan;

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      live_orphan[entry] = o_chain_live[entry]
          && !i_valid[i_entry[entry].chain_tag[ENTRY_BITS-1:0]];
    end
  end

  a_live_needs_producer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_orphan == '0);

  a_tags_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_retire || 32'(i_retire_tag) < NUM_ENTRIES) && (!i_alloc || 32'(i_alloc_tag) < NUM_ENTRIES));

  a_alloc_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> !i_valid[alloc_index] || (i_retire && retire_index == alloc_index));

  logic [NUM_ENTRIES-1:0] owed_outside;

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      owed_outside[entry] = i_valid[entry] && i_decided[entry]
          && ((i_owed_groups[entry] & ~i_entry[entry].group_mask[MAX_GROUPS-1:0]) != '0);
    end
  end

  a_owed_inside_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_outside == '0);

`endif

endmodule
