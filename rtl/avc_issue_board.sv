// Chaining scoreboard

module avc_issue_board
  import avc_pkg::*;
  import avc_issue_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // New entry
    input logic      i_alloc_valid,
    input vcu_tag_t  i_alloc_tag,
    input reg_mask_t i_alloc_write_regs,
    input reg_mask_t i_alloc_opnd_regs,

    // Entries
    input logic         [NUM_ENTRIES-1:0] i_entry_valid,
    input issue_shape_t                   i_entry_shape [NUM_ENTRIES],
    input logic         [NUM_ENTRIES-1:0] i_entry_older [NUM_ENTRIES],
    input step_pos_t                      i_entry_form  [NUM_ENTRIES],
    input step_pos_t                      i_entry_accept[NUM_ENTRIES],
    input group_end_t                     i_entry_end   [NUM_ENTRIES],
    input logic         [NUM_ENTRIES-1:0] i_entry_cut,
    input logic         [NUM_ENTRIES-1:0] i_entry_free,
    input logic                           i_drain_open,

    // Steps formed and taken by the FUs
    input logic     [NUM_FUS-1:0] i_form_valid,
    input vcu_tag_t               i_form_tag  [NUM_FUS],
    input logic     [NUM_FUS-1:0] i_take_valid,
    input vcu_tag_t               i_take_tag  [NUM_FUS],

    // Candidate steps
    input  logic      [NUM_FUS-1:0] i_cand_valid,
    input  vcu_tag_t                i_cand_tag  [NUM_FUS],
    input  reg_mask_t               i_cand_read [NUM_FUS],
    input  reg_mask_t               i_cand_write[NUM_FUS],
    output logic      [NUM_FUS-1:0] o_cand_hold,

    // Operand reads
    input  logic     i_read_cand_valid,
    input  vcu_tag_t i_read_cand_tag,
    input  logic     i_read_cand_live,
    input  vreg_t    i_read_cand_reg,
    output logic     o_read_hold,
    input  logic     i_read_fire,
    input  vcu_tag_t i_read_tag,
    input  vreg_t    i_read_reg,

    // Completion reports; the flags are not read
    input logic [NUM_FUS-1:0] i_cpl_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input complete_t [NUM_FUS-1:0] i_cpl,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic o_err_cpl_free,
    output logic o_err_cpl_reg
);

  localparam int CPL_FLOPS = TAG_W + GROUP_W + FIELD_W + 1;

  // Decode the new entry
  logic [NUM_ENTRIES-1:0] alloc_onehot;

  always_comb begin
    for (int d = 0; d < NUM_ENTRIES; d++) begin
      alloc_onehot[d] = i_alloc_valid && i_alloc_tag == vcu_tag_t'(d);
    end
  end

  // Register the completion reports
  // A report is checked and applied in the cycle after it arrives, against the entry as it was
  // when the report arrived. A report for an entry that a dispatch replaces at the end of its
  // cycle is marked stale, so that it never clears a register of the new entry.
  logic [NUM_FUS-1:0] cpl_valid_r;
  logic [NUM_FUS-1:0] cpl_free_err;
  logic [NUM_FUS-1:0] cpl_check;
  vcu_tag_t cpl_tag_r[NUM_FUS];
  logic [GROUP_W-1:0] cpl_group_r[NUM_FUS];
  logic [FIELD_W-1:0] cpl_field_r[NUM_FUS];
  logic [NUM_FUS-1:0] cpl_stale_r;

  always_comb begin
    for (int u = 0; u < NUM_FUS; u++) begin
      vcu_tag_t tag;
      logic quiet;
      tag = i_cpl[u].tag;
      quiet = i_entry_cut[tag] && !i_entry_free[tag];
      cpl_free_err[u] = i_cpl_valid[u] && !i_entry_valid[tag] && !i_drain_open;
      cpl_check[u] = i_cpl_valid[u] && i_entry_valid[tag] && !quiet
          && i_entry_shape[tag].dst.kind != DST_NONE;
    end
  end

  for (genvar u = 0; u < NUM_FUS; u++) begin : g_cpl
    logic gclk;

    avc_clock_gate #(
        .FLOPS(CPL_FLOPS)
    ) u_gate (
        .i_clk    (i_clk),
        .i_enable (i_cpl_valid[u]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    vcu_tag_t tag_r;
    logic [GROUP_W-1:0] group_r;
    logic [FIELD_W-1:0] field_r;
    logic stale_r;

    always_ff @(posedge gclk) begin
      tag_r   <= i_cpl[u].tag;
      group_r <= i_cpl[u].group;
      field_r <= i_cpl[u].field;
      stale_r <= i_alloc_valid && i_alloc_tag == i_cpl[u].tag;
    end

    assign cpl_tag_r[u]   = tag_r;
    assign cpl_group_r[u] = group_r;
    assign cpl_field_r[u] = field_r;
    assign cpl_stale_r[u] = stale_r;
  end

  // Find the register of each report
  reg_mask_t cpl_regs[NUM_FUS];
  logic [NUM_FUS-1:0] cpl_apply;

  always_comb begin
    for (int u = 0; u < NUM_FUS; u++) begin
      dst_use_e kind;
      vreg_t base;
      logic [COUNT_W-1:0] count;
      logic [GROUP_REGS-1:0] pattern;
      kind = i_entry_shape[cpl_tag_r[u]].dst.kind;
      base = i_entry_shape[cpl_tag_r[u]].dst.base;
      count = i_entry_shape[cpl_tag_r[u]].dst.count;
      pattern = '0;
      if (kind == DST_STEP) begin
        pattern[step_offset(count, cpl_group_r[u], cpl_field_r[u])] = 1'b1;
      end else if (cpl_group_r[u] == '0 && cpl_field_r[u] == '0) begin
        pattern[0] = 1'b1;
      end
      cpl_regs[u]  = place_regs(pattern, base);
      cpl_apply[u] = cpl_valid_r[u] && !cpl_stale_r[u];
    end
  end

  // Check each report against W
  // Two reports for one register in a cycle find it once, so the later FU sees it gone.
  reg_mask_t w_r[NUM_ENTRIES];
  logic [NUM_FUS-1:0] cpl_reg_err;

  always_comb begin
    for (int u = 0; u < NUM_FUS; u++) begin
      reg_mask_t taken;
      taken = '0;
      for (int v = 0; v < u; v++) begin
        if (cpl_apply[v] && cpl_tag_r[v] == cpl_tag_r[u]) taken |= cpl_regs[v];
      end
      cpl_reg_err[u] = cpl_valid_r[u]
          && (cpl_stale_r[u] || (w_r[cpl_tag_r[u]] & cpl_regs[u] & ~taken) == '0);
    end
  end

  // Gather the clears of each entry
  reg_mask_t cpl_clear[NUM_ENTRIES];

  always_comb begin
    for (int d = 0; d < NUM_ENTRIES; d++) begin
      cpl_clear[d] = '0;
      for (int u = 0; u < NUM_FUS; u++) begin
        if (cpl_apply[u] && cpl_tag_r[u] == vcu_tag_t'(d)) cpl_clear[d] |= cpl_regs[u];
      end
    end
  end

  // Keep W of every entry
  // A stop lowers the end group at the end of its cycle, and the registers of the dropped
  // groups are cut from W one cycle later. They stay in W a cycle longer than needed, which
  // can only hold a younger step back. A malformed entry holds W of its DST_STEP destination as
  // it was dispatched until the entry leaves, through its reports and stops alike.
  reg_mask_t write_keep[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] write_cut;

  for (genvar d = 0; d < NUM_ENTRIES; d++) begin : g_write
    logic gclk;
    logic enable;
    logic held;

    assign held = i_entry_shape[d].malformed && i_entry_shape[d].dst.kind == DST_STEP;

    always_comb begin
      write_keep[d] = range_write_regs(i_entry_shape[d], i_entry_end[d]);
      write_cut[d]  = i_entry_valid[d] && !held && (w_r[d] & ~write_keep[d]) != '0;
    end

    assign enable = alloc_onehot[d] || (!held && cpl_clear[d] != '0) || write_cut[d];

    avc_clock_gate #(
        .FLOPS(NUM_REGS)
    ) u_gate (
        .i_clk    (i_clk),
        .i_enable (enable),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    reg_mask_t regs_r;

    always_ff @(posedge gclk) begin
      if (alloc_onehot[d]) begin
        regs_r <= i_alloc_write_regs;
      end else begin
        regs_r <= regs_r & ~cpl_clear[d] & write_keep[d];
      end
    end

    assign w_r[d] = regs_r;
  end

  // Find R after each presented step
  // R of an entry after its presented step is taken is found when the step is formed, which
  // keeps the range function off the path from the take. A stop while the step waits leaves this
  // a superset, so it is cut by the entry's current R, which already holds the stop.
  reg_mask_t take_read_r[NUM_FUS];

  for (genvar u = 0; u < NUM_FUS; u++) begin : g_take
    logic gclk;
    vcu_tag_t tag;
    reg_mask_t regs_r;

    assign tag = i_form_tag[u];

    avc_clock_gate #(
        .FLOPS(NUM_REGS)
    ) u_gate (
        .i_clk    (i_clk),
        .i_enable (i_form_valid[u]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    always_ff @(posedge gclk) begin
      regs_r <= range_read_regs(
          i_entry_shape[tag],
          step_next(
              i_entry_form[tag], i_entry_shape[tag].nf_m1
          ),
          i_entry_end[tag]
      );
    end

    assign take_read_r[u] = regs_r;
  end

  // Keep the step R of every entry
  // The register takes R at the position after a step taken in this cycle, else at the table's
  // accept position, so a stop reaches it one cycle late and only holds younger steps longer.
  // A new entry starts with every register, because no younger entry looks at it before the
  // next cycle.
  reg_mask_t step_read_r[NUM_ENTRIES];
  reg_mask_t opnd_read_r[NUM_ENTRIES];

  for (genvar d = 0; d < NUM_ENTRIES; d++) begin : g_read
    logic step_gclk;
    logic opnd_gclk;
    logic read_now;
    logic [NUM_FUS-1:0] take_hit;
    reg_mask_t step_read_now;
    reg_mask_t step_read_nxt;
    logic step_enable;

    always_comb begin
      for (int u = 0; u < NUM_FUS; u++) begin
        take_hit[u] = i_take_valid[u] && i_take_tag[u] == vcu_tag_t'(d);
      end
      step_read_now = range_read_regs(i_entry_shape[d], i_entry_accept[d], i_entry_end[d]);
      step_read_nxt = step_read_now;
      for (int u = 0; u < NUM_FUS; u++) begin
        if (take_hit[u]) step_read_nxt = take_read_r[u] & step_read_r[d];
      end
      if (alloc_onehot[d]) step_read_nxt = '1;
    end

    assign step_enable = alloc_onehot[d] || take_hit != '0
        || (i_entry_valid[d] && step_read_r[d] != step_read_now);

    assign read_now = i_read_fire && i_read_tag == vcu_tag_t'(d);

    avc_clock_gate #(
        .FLOPS(NUM_REGS)
    ) u_step_gate (
        .i_clk    (i_clk),
        .i_enable (step_enable),
        .i_test_en(i_test_en),
        .o_gclk   (step_gclk)
    );

    avc_clock_gate #(
        .FLOPS(NUM_REGS)
    ) u_opnd_gate (
        .i_clk    (i_clk),
        .i_enable (alloc_onehot[d] || read_now),
        .i_test_en(i_test_en),
        .o_gclk   (opnd_gclk)
    );

    reg_mask_t step_r;
    reg_mask_t opnd_r;

    always_ff @(posedge step_gclk) begin
      step_r <= step_read_nxt;
    end

    always_ff @(posedge opnd_gclk) begin
      if (alloc_onehot[d]) begin
        opnd_r <= i_alloc_opnd_regs;
      end else begin
        opnd_r[i_read_reg] <= 1'b0;
      end
    end

    assign step_read_r[d] = step_r;
    assign opnd_read_r[d] = opnd_r;
  end

  // Form the holds of the candidate steps
  // entry_older names only valid entries, so W and R of a free entry never count.
  reg_mask_t read_all[NUM_ENTRIES];
  reg_mask_t write_union[NUM_FUS];
  reg_mask_t read_union[NUM_FUS];

  always_comb begin
    for (int d = 0; d < NUM_ENTRIES; d++) begin
      read_all[d] = step_read_r[d] | opnd_read_r[d];
    end
    for (int u = 0; u < NUM_FUS; u++) begin
      logic [NUM_ENTRIES-1:0] older;
      older = i_entry_older[i_cand_tag[u]];
      write_union[u] = '0;
      read_union[u] = '0;
      for (int d = 0; d < NUM_ENTRIES; d++) begin
        if (older[d]) begin
          write_union[u] |= w_r[d];
          read_union[u] |= read_all[d];
        end
      end
      o_cand_hold[u] = i_cand_valid[u] && ((i_cand_read[u] & write_union[u]) != '0
          || (i_cand_write[u] & (write_union[u] | read_union[u])) != '0);
    end
  end

  // Hold the operand read
  // The union is formed before the register is selected, because the register comes from an
  // add in the operand unit and arrives later than the tag.
  reg_mask_t read_cand_union;

  always_comb begin
    logic [NUM_ENTRIES-1:0] older;
    older = i_entry_older[i_read_cand_tag];
    read_cand_union = '0;
    for (int d = 0; d < NUM_ENTRIES; d++) begin
      if (older[d]) read_cand_union |= w_r[d];
    end
  end

  assign o_read_hold = i_read_cand_valid && i_read_cand_live && read_cand_union[i_read_cand_reg];

  // Register the error pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r <= '0;
      o_err_cpl_free <= 1'b0;
      o_err_cpl_reg <= 1'b0;
    end else begin
      cpl_valid_r <= cpl_check;
      o_err_cpl_free <= cpl_free_err != '0;
      o_err_cpl_reg <= cpl_reg_err != '0;
    end
  end

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Report valid bits and the error pulses
  localparam int UNGATED_FLOPS = NUM_FUS + 2;

  int unsigned total_flops;
  int unsigned enabled_flops;
  int unsigned entry_total[NUM_ENTRIES];
  int unsigned entry_enabled[NUM_ENTRIES];
  int unsigned cpl_total[NUM_FUS];
  int unsigned cpl_enabled[NUM_FUS];
  int unsigned take_total[NUM_FUS];
  int unsigned take_enabled[NUM_FUS];

  for (genvar d = 0; d < NUM_ENTRIES; d++) begin : g_entry_count
    assign entry_total[d] = g_write[d].u_gate.total_flops + g_read[d].u_step_gate.total_flops
        + g_read[d].u_opnd_gate.total_flops;
    assign entry_enabled[d] = g_write[d].u_gate.enabled_flops
        + g_read[d].u_step_gate.enabled_flops + g_read[d].u_opnd_gate.enabled_flops;
  end

  for (genvar u = 0; u < NUM_FUS; u++) begin : g_cpl_count
    assign cpl_total[u] = g_cpl[u].u_gate.total_flops;
    assign cpl_enabled[u] = g_cpl[u].u_gate.enabled_flops;
    assign take_total[u] = g_take[u].u_gate.total_flops;
    assign take_enabled[u] = g_take[u].u_gate.enabled_flops;
  end

  always_comb begin
    total_flops   = UNGATED_FLOPS;
    enabled_flops = UNGATED_FLOPS;
    for (int d = 0; d < NUM_ENTRIES; d++) begin
      total_flops += entry_total[d];
      enabled_flops += entry_enabled[d];
    end
    for (int u = 0; u < NUM_FUS; u++) begin
      total_flops += cpl_total[u] + take_total[u];
      enabled_flops += cpl_enabled[u] + take_enabled[u];
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
  a_cpl_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_free_err == '0);

  a_cpl_reg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_reg_err == '0);

  a_read_of_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_fire |-> i_entry_valid[i_read_tag] && opnd_read_r[i_read_tag][i_read_reg]);

  a_read_cand_of_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_cand_valid && i_read_cand_live |-> i_entry_valid[i_read_cand_tag]);

  a_alloc_to_free_or_cut_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> !i_entry_valid[i_alloc_tag] || i_entry_cut[i_alloc_tag]);

  for (genvar u = 0; u < NUM_FUS; u++) begin : g_fu_checks
    a_cand_of_valid_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_cand_valid[u] |-> i_entry_valid[i_cand_tag[u]]);

    a_take_of_valid_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_take_valid[u] |-> i_entry_valid[i_take_tag[u]]);
  end

  for (genvar d = 0; d < NUM_ENTRIES; d++) begin : g_entry_checks
    reg_mask_t read_exact;
    reg_mask_t write_exact;
    logic settled;
    logic same_entry;
    group_end_t end_r;
    logic valid_r;
    logic alloc_r;
    logic stopped_r;
    reg_mask_t write_r;
    reg_mask_t step_r;
    reg_mask_t opnd_r;

    always_ff @(posedge i_clk) begin
      end_r   <= i_entry_end[d];
      valid_r <= i_entry_valid[d];
      alloc_r <= alloc_onehot[d];
      write_r <= w_r[d];
      step_r  <= step_read_r[d];
      opnd_r  <= opnd_read_r[d];
      if (alloc_onehot[d]) stopped_r <= 1'b0;
      else if (i_entry_valid[d] && valid_r && i_entry_end[d] != end_r) stopped_r <= 1'b1;
    end

    assign same_entry = i_entry_valid[d] && valid_r && !alloc_r;
    assign settled = same_entry && i_entry_end[d] == end_r;

    assign read_exact = range_read_regs(i_entry_shape[d], i_entry_accept[d], i_entry_end[d]);
    assign write_exact = range_write_regs(i_entry_shape[d], i_entry_end[d]);

    a_older_entries_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_entry_older[d] & ~i_entry_valid) == '0 && !i_entry_older[d][d]);

    a_step_read_never_short :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_entry_valid[d] |-> (read_exact & ~step_read_r[d]) == '0);

    a_step_read_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        settled && !stopped_r |-> step_read_r[d] == read_exact);

    a_sets_never_grow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        same_entry |-> (w_r[d] & ~write_r) == '0 && (step_read_r[d] & ~step_r) == '0
        && (opnd_read_r[d] & ~opnd_r) == '0);

    a_write_within_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        settled && !g_write[d].held |-> (w_r[d] & ~write_exact) == '0);

    a_malformed_write_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        same_entry && g_write[d].held |-> w_r[d] == write_r);
  end
`endif

endmodule
