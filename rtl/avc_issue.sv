// Lane issue and chaining scoreboard top level

module avc_issue
  import avc_pkg::NUM_ENTRIES;
  import avc_pkg::NUM_FUS;
  import avc_pkg::VLEN;
  import avc_pkg::vcu_tag_t;
  import avc_pkg::op_class_e;
  import avc_pkg::complete_t;
  import avc_pkg::answer_t;
  import avc_pkg::irq_accept_t;
  import avc_pkg::retire_t;
  import avc_mau_pkg::mau_operand_t;
  import avc_issue_pkg::ISSUE_ERR_W;
  import avc_issue_pkg::IERR_CPL_FREE;
  import avc_issue_pkg::IERR_CPL_REG;
  import avc_issue_pkg::vreg_t;
  import avc_issue_pkg::reg_mask_t;
  import avc_issue_pkg::group_end_t;
  import avc_issue_pkg::issue_disp_t;
  import avc_issue_pkg::issue_step_t;
  import avc_issue_pkg::issue_shape_t;
  import avc_issue_pkg::issue_job_t;
  import avc_issue_pkg::step_pos_t;
  import avc_issue_pkg::stop_t;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Dispatch
    input logic        i_disp_valid,
    input issue_disp_t i_disp,

    // Steps to the FUs
    output logic        [NUM_FUS-1:0] o_step_valid,
    output issue_step_t [NUM_FUS-1:0] o_step,
    input  logic        [NUM_FUS-1:0] i_step_ready,

    // Completion reports
    input logic      [NUM_FUS-1:0] i_cpl_valid,
    input complete_t [NUM_FUS-1:0] i_cpl,

    // VCU notices
    input logic                          i_kill_valid,
    input logic        [NUM_ENTRIES-1:0] i_kill_mask,
    input logic                          i_ans_event_valid,
    input answer_t                       i_ans_event,
    input logic                          i_irq_accept_valid,
    input irq_accept_t                   i_irq_accept,
    input logic                          i_ret_valid,
    input retire_t                       i_ret,

    // Register reads
    output logic             o_rf_read_valid,
    output vreg_t            o_rf_read_reg,
    input  logic  [VLEN-1:0] i_rf_read_data,

    // Operand beats to the MAU
    output logic         o_opnd_valid,
    output mau_operand_t o_opnd,
    input  logic         i_opnd_ready,

    // Protocol errors
    output logic [ISSUE_ERR_W-1:0] o_err_status
);

  // New entry
  logic alloc_valid;
  vcu_tag_t alloc_tag;
  issue_shape_t alloc_shape;
  group_end_t alloc_end;
  reg_mask_t alloc_write_regs;
  reg_mask_t alloc_opnd_regs;
  logic alloc_job_valid;
  issue_job_t alloc_job;

  // Entries
  logic [NUM_ENTRIES-1:0] entry_valid;
  issue_shape_t entry_shape[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] entry_older[NUM_ENTRIES];
  step_pos_t entry_form[NUM_ENTRIES];
  step_pos_t entry_accept[NUM_ENTRIES];
  group_end_t entry_end[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] entry_cut;
  logic [NUM_ENTRIES-1:0] entry_free;
  stop_t entry_stop[NUM_ENTRIES];
  logic drain_open;

  // Sequencers
  logic [NUM_FUS-1:0] form_valid;
  vcu_tag_t form_tag[NUM_FUS];
  logic [NUM_FUS-1:0] take_valid;
  vcu_tag_t take_tag[NUM_FUS];
  logic [NUM_FUS-1:0] cand_valid;
  vcu_tag_t cand_tag[NUM_FUS];
  reg_mask_t cand_read[NUM_FUS];
  reg_mask_t cand_write[NUM_FUS];
  logic [NUM_FUS-1:0] cand_hold;
  logic [NUM_FUS-1:0] step_valid;

  // Operand reads
  logic read_cand_valid;
  vcu_tag_t read_cand_tag;
  logic read_cand_live;
  vreg_t read_cand_reg;
  logic read_hold;
  logic read_fire;
  vcu_tag_t read_tag;
  vreg_t read_reg;
  logic rf_read_valid;
  logic opnd_valid;

  // Error pulses
  logic [ISSUE_ERR_W-1:0] intake_error;
  logic [ISSUE_ERR_W-1:0] table_error;
  logic [ISSUE_ERR_W-1:0] operand_error;
  logic err_cpl_free;
  logic err_cpl_reg;

  // Hold the ports in reset
  // The units reset synchronously, so their registered valid bits still hold the state from
  // before the first reset cycle, and no transfer may count during reset.
  logic [NUM_FUS-1:0] step_ready;
  logic opnd_ready;

  assign step_ready = i_step_ready & {NUM_FUS{i_rst_n}};
  assign opnd_ready = i_opnd_ready && i_rst_n;

  assign o_step_valid = step_valid & {NUM_FUS{i_rst_n}};
  assign o_rf_read_valid = rf_read_valid && i_rst_n;
  assign o_opnd_valid = opnd_valid && i_rst_n;

  avc_issue_intake u_intake (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_test_en         (i_test_en),
      .i_disp_valid      (i_disp_valid),
      .i_disp            (i_disp),
      .i_kill_valid      (i_kill_valid),
      .i_kill_mask       (i_kill_mask),
      .o_alloc_valid     (alloc_valid),
      .o_alloc_tag       (alloc_tag),
      .o_alloc_shape     (alloc_shape),
      .o_alloc_end       (alloc_end),
      .o_alloc_write_regs(alloc_write_regs),
      .o_alloc_opnd_regs (alloc_opnd_regs),
      .o_alloc_job_valid (alloc_job_valid),
      .o_alloc_job       (alloc_job),
      .o_error           (intake_error)
  );

  avc_issue_table u_table (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_test_en         (i_test_en),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_tag       (alloc_tag),
      .i_alloc_shape     (alloc_shape),
      .i_alloc_end       (alloc_end),
      .i_kill_valid      (i_kill_valid),
      .i_kill_mask       (i_kill_mask),
      .i_ans_event_valid (i_ans_event_valid),
      .i_ans_event       (i_ans_event),
      .i_irq_accept_valid(i_irq_accept_valid),
      .i_irq_accept      (i_irq_accept),
      .i_ret_valid       (i_ret_valid),
      .i_ret             (i_ret),
      .i_form_valid      (form_valid),
      .i_form_tag        (form_tag),
      .i_take_valid      (take_valid),
      .i_take_tag        (take_tag),
      .o_entry_valid     (entry_valid),
      .o_entry_shape     (entry_shape),
      .o_entry_older     (entry_older),
      .o_entry_form      (entry_form),
      .o_entry_accept    (entry_accept),
      .o_entry_end       (entry_end),
      .o_entry_cut       (entry_cut),
      .o_entry_free      (entry_free),
      .o_entry_stop      (entry_stop),
      .o_drain_open      (drain_open),
      .o_error           (table_error)
  );

  avc_issue_board u_board (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_test_en         (i_test_en),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_tag       (alloc_tag),
      .i_alloc_write_regs(alloc_write_regs),
      .i_alloc_opnd_regs (alloc_opnd_regs),
      .i_entry_valid     (entry_valid),
      .i_entry_shape     (entry_shape),
      .i_entry_older     (entry_older),
      .i_entry_form      (entry_form),
      .i_entry_accept    (entry_accept),
      .i_entry_end       (entry_end),
      .i_entry_cut       (entry_cut),
      .i_entry_free      (entry_free),
      .i_drain_open      (drain_open),
      .i_form_valid      (form_valid),
      .i_form_tag        (form_tag),
      .i_take_valid      (take_valid),
      .i_take_tag        (take_tag),
      .i_cand_valid      (cand_valid),
      .i_cand_tag        (cand_tag),
      .i_cand_read       (cand_read),
      .i_cand_write      (cand_write),
      .o_cand_hold       (cand_hold),
      .i_read_cand_valid (read_cand_valid),
      .i_read_cand_tag   (read_cand_tag),
      .i_read_cand_live  (read_cand_live),
      .i_read_cand_reg   (read_cand_reg),
      .o_read_hold       (read_hold),
      .i_read_fire       (read_fire),
      .i_read_tag        (read_tag),
      .i_read_reg        (read_reg),
      .i_cpl_valid       (i_cpl_valid),
      .i_cpl             (i_cpl),
      .o_err_cpl_free    (err_cpl_free),
      .o_err_cpl_reg     (err_cpl_reg)
  );

  for (genvar f = 0; f < NUM_FUS; f++) begin : g_seq
    avc_issue_seq #(
        .FU(op_class_e'(f))
    ) u_seq (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_test_en     (i_test_en),
        .i_alloc_valid (alloc_valid),
        .i_alloc_tag   (alloc_tag),
        .i_alloc_shape (alloc_shape),
        .i_alloc_end   (alloc_end),
        .i_entry_valid (entry_valid),
        .i_entry_shape (entry_shape),
        .i_entry_older (entry_older),
        .i_entry_form  (entry_form),
        .i_entry_accept(entry_accept),
        .i_entry_end   (entry_end),
        .i_entry_cut   (entry_cut),
        .i_entry_stop  (entry_stop),
        .o_cand_valid  (cand_valid[f]),
        .o_cand_tag    (cand_tag[f]),
        .o_cand_read   (cand_read[f]),
        .o_cand_write  (cand_write[f]),
        .i_cand_hold   (cand_hold[f]),
        .o_form_valid  (form_valid[f]),
        .o_form_tag    (form_tag[f]),
        .o_take_valid  (take_valid[f]),
        .o_take_tag    (take_tag[f]),
        .o_step_valid  (step_valid[f]),
        .o_step        (o_step[f]),
        .i_step_ready  (step_ready[f])
    );
  end

  avc_issue_operand u_operand (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_test_en        (i_test_en),
      .i_alloc_tag      (alloc_tag),
      .i_alloc_job_valid(alloc_job_valid),
      .i_alloc_job      (alloc_job),
      .i_kill_valid     (i_kill_valid),
      .i_kill_mask      (i_kill_mask),
      .i_ret_valid      (i_ret_valid),
      .i_ret_tag        (i_ret.tag),
      .i_entry_cut      (entry_cut),
      .i_entry_free     (entry_free),
      .o_read_cand_valid(read_cand_valid),
      .o_read_cand_tag  (read_cand_tag),
      .o_read_cand_live (read_cand_live),
      .o_read_cand_reg  (read_cand_reg),
      .i_read_hold      (read_hold),
      .o_read_fire      (read_fire),
      .o_read_tag       (read_tag),
      .o_read_reg       (read_reg),
      .o_rf_read_valid  (rf_read_valid),
      .o_rf_read_reg    (o_rf_read_reg),
      .i_rf_read_data   (i_rf_read_data),
      .o_opnd_valid     (opnd_valid),
      .o_opnd           (o_opnd),
      .i_opnd_ready     (opnd_ready),
      .o_error          (operand_error)
  );

  // Gather the sticky error bits
  logic [ISSUE_ERR_W-1:0] error_pulse;
  logic [ISSUE_ERR_W-1:0] err_status_r;

  always_comb begin
    error_pulse = intake_error | table_error | operand_error;
    error_pulse[IERR_CPL_FREE] = error_pulse[IERR_CPL_FREE] || err_cpl_free;
    error_pulse[IERR_CPL_REG] = error_pulse[IERR_CPL_REG] || err_cpl_reg;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_status_r <= '0;
    end else begin
      err_status_r <= err_status_r | error_pulse;
    end
  end

  assign o_err_status = err_status_r;

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  localparam int UNGATED_FLOPS = ISSUE_ERR_W;

  // verilator lint_off UNUSEDSIGNAL
  int unsigned total_flops;
  int unsigned enabled_flops;
  // verilator lint_on UNUSEDSIGNAL
  int unsigned seq_total[NUM_FUS];
  int unsigned seq_enabled[NUM_FUS];

  for (genvar f = 0; f < NUM_FUS; f++) begin : g_seq_count
    assign seq_total[f]   = g_seq[f].u_seq.total_flops;
    assign seq_enabled[f] = g_seq[f].u_seq.enabled_flops;
  end

  always_comb begin
    total_flops = UNGATED_FLOPS + u_intake.total_flops + u_table.total_flops
        + u_board.total_flops + u_operand.total_flops;
    enabled_flops = UNGATED_FLOPS + u_intake.enabled_flops + u_table.enabled_flops
        + u_board.enabled_flops + u_operand.enabled_flops;
    for (int f = 0; f < NUM_FUS; f++) begin
      total_flops += seq_total[f];
      enabled_flops += seq_enabled[f];
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
  a_outputs_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_step_valid == '0 && !o_rf_read_valid
      && !o_opnd_valid);

  a_error_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> ($past(
      o_err_status
  ) & ~o_err_status) == '0);

  a_error_clear_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_err_status == '0);

  for (genvar f = 0; f < NUM_FUS; f++) begin : g_fu_checks
    a_step_of_own_fu :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_step_valid[f] |-> entry_valid[o_step[f].tag]
        && entry_shape[o_step[f].tag].fu == op_class_e'(f));
  end

  a_one_alloc_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_job_valid |-> alloc_valid && alloc_job.tag == alloc_tag);
`endif

endmodule
