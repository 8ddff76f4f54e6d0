// Flag merger

module avc_flag_merge
  import avc_pkg::NUM_FUS;
  import avc_pkg::FIELD_W;
  import avc_pkg::FFLAGS_W;
  import avc_pkg::scalar_tag_t;
  import avc_pkg::vcu_tag_t;
  import avc_pkg::entry_t;
  import avc_pkg::complete_t;
  import avc_pkg::stag_older;
  import avc_pkg::flat_decode;
#(
    parameter int NUM_ENTRIES = avc_pkg::NUM_ENTRIES,
    // verilator lint_off UNUSEDPARAM
    // The element sizes are not used here, and stay for the common unit parameter set.
    parameter int VLEN = avc_pkg::VLEN,
    parameter int MAX_ELEMS = avc_pkg::MAX_ELEMS,
    // verilator lint_on UNUSEDPARAM
    parameter int MAX_GROUPS = avc_pkg::MAX_GROUPS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Allocation
    input logic     i_alloc,
    input vcu_tag_t i_alloc_tag,

    // Table state
    input logic [NUM_ENTRIES-1:0] i_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the scalar tag, segment fields and flag kinds are read.
    input entry_t i_entry[NUM_ENTRIES],
    // verilator lint_on UNUSEDSIGNAL
    input logic [MAX_GROUPS-1:0] i_done_groups[NUM_ENTRIES],

    // Retire candidate and its stop point
    input vcu_tag_t i_retire_tag,
    input logic [NUM_ENTRIES-1:0] i_decided,
    input logic [MAX_GROUPS-1:0] i_keep_groups[NUM_ENTRIES],

    // Completion reports
    input logic      [NUM_FUS-1:0] i_cpl_valid,
    input complete_t               i_cpl      [NUM_FUS],

    // Accrued flags of the retire candidate
    output logic [FFLAGS_W-1:0] o_retire_fflags,
    output logic                o_retire_vxsat,

    // Settled query
    input  logic        i_flagq_valid,
    input  scalar_tag_t i_flagq_stag,
    output logic        o_flagq_settled
);

  typedef struct packed {
    logic [FFLAGS_W-1:0] fflags;
    logic vxsat;
  } group_flags_t;

  typedef logic [MAX_GROUPS-1:0] groups_t;
  typedef group_flags_t [MAX_GROUPS-1:0] entry_flags_t;

  logic [NUM_ENTRIES-1:0] alloc_hit;
  logic [NUM_ENTRIES-1:0] retire_hit;

  logic [NUM_FUS-1:0][2**FIELD_W-1:0][MAX_GROUPS-1:0] report_shapes;
  logic [NUM_FUS-1:0] report_repeat;
  logic [NUM_FUS-1:0] report_kept;
  logic [NUM_FUS-1:0][NUM_ENTRIES-1:0] report_tag_hit;
  logic [NUM_FUS-1:0][NUM_ENTRIES-1:0] report_apply;
  logic [NUM_FUS-1:0][NUM_ENTRIES-1:0][MAX_GROUPS-1:0] report_groups;
  logic [NUM_FUS-1:0][NUM_ENTRIES-1:0] report_hit;
  logic [NUM_ENTRIES-1:0] report_entry_hit;

  logic [NUM_ENTRIES-1:0] bank_enable;
  entry_flags_t [NUM_ENTRIES-1:0] bank_nxt;
  entry_flags_t [NUM_ENTRIES-1:0] bank;

  entry_flags_t retire_bank;
  logic [MAX_GROUPS-1:0] retire_keep;
  group_flags_t retire_accrued;

  logic [NUM_ENTRIES-1:0] older_producer;
  logic settled_nxt;
  logic settled_r;

  // Decode allocation and the retire candidate
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      alloc_hit[e]  = i_alloc && (i_alloc_tag == vcu_tag_t'(e));
      retire_hit[e] = i_retire_tag == vcu_tag_t'(e);
    end
  end

  // Locate each report
  // The flat group is g * nf + field. A report is kept under the same rules
  // as in the completion tracker: its entry is valid, the field exists, the
  // group belongs to the entry and has not completed, and no lower port
  // reports the same group in this cycle. Each entry matches every report
  // against its own field count and completed groups, because a lookup of
  // these by tag sat on the path from the completion ports to the banks.
  always_comb begin
    for (int f = 0; f < NUM_FUS; f++) begin
      for (int shape = 0; shape < 2 ** FIELD_W; shape++) begin
        report_shapes[f][shape] = '0;
        if (i_cpl[f].field <= FIELD_W'(shape)) begin
          report_shapes[f][shape] =
              groups_t'(flat_decode(i_cpl[f].group, i_cpl[f].field, FIELD_W'(shape)));
        end
      end

      report_repeat[f] = 1'b0;
      for (int lower = 0; lower < f; lower++) begin
        if (i_cpl_valid[lower] && (i_cpl[lower].tag == i_cpl[f].tag) &&
            (i_cpl[lower].group == i_cpl[f].group) && (i_cpl[lower].field == i_cpl[f].field)) begin
          report_repeat[f] = 1'b1;
        end
      end
      report_kept[f] = i_cpl_valid[f] && !report_repeat[f];
    end

    report_entry_hit = '0;
    for (int f = 0; f < NUM_FUS; f++) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        report_tag_hit[f][e] = i_cpl[f].tag == vcu_tag_t'(e);
        report_groups[f][e]  = report_shapes[f][i_entry[e].nf_m1] & ~i_done_groups[e];
        if (!report_tag_hit[f][e]) report_groups[f][e] = '0;
        report_apply[f][e] = report_kept[f] && i_valid[e];
        report_hit[f][e] = report_apply[f][e] && (|report_groups[f][e]);
        report_entry_hit[e] = report_entry_hit[e] || report_hit[f][e];
      end
    end
  end

  // Merge reports into the bank
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      bank_enable[e] = alloc_hit[e] || report_entry_hit[e];
      bank_nxt[e] = bank[e];
      for (int f = 0; f < NUM_FUS; f++) begin
        for (int g = 0; g < MAX_GROUPS; g++) begin
          if (report_apply[f][e] && report_groups[f][e][g]) begin
            bank_nxt[e][g].fflags = bank_nxt[e][g].fflags | i_cpl[f].fflags;
            bank_nxt[e][g].vxsat  = bank_nxt[e][g].vxsat | i_cpl[f].vxsat;
          end
        end
      end
      if (alloc_hit[e]) bank_nxt[e] = '0;
    end
  end

  // Store flags per entry
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_bank
    logic gclk;
    entry_flags_t flags_r;

    avc_clock_gate #(
        .FLOPS($bits(entry_flags_t))
    ) u_bank_gate (
        .i_clk    (i_clk),
        .i_enable (bank_enable[e]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    always_ff @(posedge gclk) begin
      flags_r <= bank_nxt[e];
    end

    assign bank[e] = flags_r;
  end

  // Accrue the flags of the retire candidate
  // The bank already holds every report of the previous cycle, which is the
  // earliest cycle in which an entry can retire after its last report. Groups
  // outside an entry never take a report, so an undecided entry keeps them all.
  always_comb begin
    retire_bank = '0;
    retire_keep = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (retire_hit[e]) begin
        retire_bank = bank[e];
        retire_keep = i_decided[e] ? i_keep_groups[e] : '1;
      end
    end

    retire_accrued = '0;
    for (int g = 0; g < MAX_GROUPS; g++) begin
      if (retire_keep[g]) retire_accrued = retire_accrued | retire_bank[g];
    end
  end

  assign o_retire_fflags = retire_accrued.fflags;
  assign o_retire_vxsat  = retire_accrued.vxsat;

  // Answer the settled query
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      older_producer[e] = i_valid[e] && (i_entry[e].flag_fp || i_entry[e].flag_sat) &&
          stag_older(i_entry[e].stag, i_flagq_stag);
    end
    settled_nxt = i_flagq_valid && !(|older_producer);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 1'b0;
    end else begin
      settled_r <= settled_nxt;
    end
  end

  assign o_flagq_settled = settled_r;

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Settled answer
  localparam int UNGATED_FLOPS = 1;

  int unsigned total_flops;
  int unsigned enabled_flops;
  int unsigned entry_total[NUM_ENTRIES];
  int unsigned entry_enabled[NUM_ENTRIES];

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_entry_count
    assign entry_total[e]   = gen_bank[e].u_bank_gate.total_flops;
    assign entry_enabled[e] = gen_bank[e].u_bank_gate.enabled_flops;
  end

  always_comb begin
    total_flops   = UNGATED_FLOPS;
    enabled_flops = UNGATED_FLOPS;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      total_flops += entry_total[e];
      enabled_flops += entry_enabled[e];
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
  a_settled_follows_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flagq_settled |-> $past(
      i_flagq_valid
  ));

  a_settled_no_older_producer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flagq_settled |-> $past(
      !(|older_producer)
  ));

  a_report_not_on_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(alloc_hit & report_entry_hit)));

  for (genvar f = 0; f < NUM_FUS; f++) begin : gen_report_assert
    a_report_one_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(report_hit[f]));

    for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_entry
      a_report_one_group :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(report_groups[f][e]));
    end
  end

  a_retire_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|(i_valid & retire_hit)) |-> !$isunknown(
      {o_retire_fflags, o_retire_vxsat}
  ));
`endif

endmodule
