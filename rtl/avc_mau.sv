// Memory address unit top level

module avc_mau
  import avc_pkg::NUM_ENTRIES;
  import avc_pkg::XLATE_PORTS;
  import avc_pkg::vcu_tag_t;
  import avc_pkg::xlate_t;
  import avc_pkg::answer_t;
  import avc_pkg::irq_accept_t;
  import avc_pkg::release_t;
  import avc_pkg::retire_t;
  import avc_pkg::VLEN;
  import avc_pkg::VL_W;
  import avc_pkg::ELEM_W;
  import avc_mau_pkg::MAU_ERR_W;
  import avc_mau_pkg::NUM_RECORDS;
  import avc_mau_pkg::NUM_LOOKUPS;
  import avc_mau_pkg::PIECE_DEPTH;
  import avc_mau_pkg::MERR_TLB_ID;
  import avc_mau_pkg::MERR_MEM_HANDSHAKE;
  import avc_mau_pkg::vaddr_t;
  import avc_mau_pkg::rec_idx_t;
  import avc_mau_pkg::lookup_id_t;
  import avc_mau_pkg::piece_idx_t;
  import avc_mau_pkg::mau_record_t;
  import avc_mau_pkg::rec_state_t;
  import avc_mau_pkg::piece_t;
  import avc_mau_pkg::slot_state_t;
  import avc_mau_pkg::mau_instr_t;
  import avc_mau_pkg::mau_operand_t;
  import avc_mau_pkg::tlb_req_t;
  import avc_mau_pkg::tlb_rsp_t;
  import avc_mau_pkg::mem_access_t;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Instructions
    input  logic       i_instr_valid,
    input  mau_instr_t i_instr,
    output logic       o_instr_ready,

    // Mask and index beats
    input  logic         i_opnd_valid,
    input  mau_operand_t i_opnd,
    output logic         o_opnd_ready,

    // Page lookups
    output logic     o_tlb_req_valid,
    output tlb_req_t o_tlb_req,
    input  logic     i_tlb_req_ready,
    input  logic     i_tlb_rsp_valid,
    input  tlb_rsp_t i_tlb_rsp,

    // Translation reports to the VCU
    output logic   [XLATE_PORTS-1:0] o_xlate_valid,
    output xlate_t [XLATE_PORTS-1:0] o_xlate,

    // VCU notices
    input logic                          i_kill_valid,
    input logic        [NUM_ENTRIES-1:0] i_kill_mask,
    input logic                          i_ans_event_valid,
    input answer_t                       i_ans_event,
    input logic                          i_irq_accept_valid,
    input irq_accept_t                   i_irq_accept,
    input logic                          i_rel_valid,
    input release_t                      i_rel,
    input logic                          i_ret_valid,
    input retire_t                       i_ret,

    // Memory accesses
    output logic        o_mem_valid,
    output mem_access_t o_mem,
    input  logic        i_mem_ready,

    // Protocol errors
    output logic [MAU_ERR_W-1:0] o_err_status
);

  // Records and notices
  logic alloc;
  rec_idx_t alloc_rec;
  mau_record_t alloc_record;
  logic alloc_start_wait;
  logic start_valid;
  rec_idx_t start_rec;
  vaddr_t start_addr;
  logic free_valid;
  rec_idx_t free_rec;

  mau_record_t rec[NUM_RECORDS];
  rec_state_t rec_state[NUM_RECORDS];
  logic [NUM_RECORDS-1:0] rec_older[NUM_RECORDS];
  logic [NUM_RECORDS-1:0] rec_kill_now;
  logic [NUM_RECORDS-1:0] rec_stop_now;
  logic [NUM_ENTRIES-1:0] drain_killed;
  logic walk_valid;
  rec_idx_t walk_rec;
  logic walk_next_valid;
  rec_idx_t walk_next_rec;

  // No unit reads the same-cycle stop element or release update, because every unit uses the
  // registered values from the next cycle on.
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_on UNUSEDSIGNAL

  // Walk and operands
  logic walk_start;
  rec_idx_t walk_start_rec;
  logic walk_end;
  rec_idx_t walk_end_rec;
  rec_idx_t opnd_rec;
  logic idx_req_valid;
  logic [ELEM_W-1:0] idx_req_elem;
  logic mask_valid;
  logic [VLEN-1:0] mask;
  logic idx_valid;
  vaddr_t idx_value;
  logic [NUM_RECORDS-1:0] opnd_rec_busy;

  // Translation
  logic piece_valid;
  piece_t piece;
  logic piece_ready;
  logic [NUM_RECORDS-1:0] rec_fault_known;
  logic [NUM_RECORDS-1:0] xlate_rec_busy;
  logic queue_push;
  piece_t queue_piece;
  lookup_id_t queue_slot;
  logic queue_ready;
  slot_state_t slot[NUM_LOOKUPS];
  logic piece_pop;
  lookup_id_t pop_slot;
  logic pop_lookup;
  logic tlb_req_valid;

  // Piece queue, reports and accesses
  logic [PIECE_DEPTH-1:0] entry_valid;
  piece_t entry_piece[PIECE_DEPTH];
  lookup_id_t entry_slot[PIECE_DEPTH];
  piece_idx_t queue_head;
  logic queue_pushed;
  piece_idx_t push_index;
  logic [PIECE_DEPTH-1:0] report_owed;
  logic [NUM_RECORDS-1:0] access_rec_busy;
  logic [XLATE_PORTS-1:0] xlate_valid;
  logic mem_valid;

  // Error pulses
  logic [MAU_ERR_W-1:0] intake_error;
  logic [MAU_ERR_W-1:0] operand_error;
  logic err_tlb_id;
  logic err_handshake;

  // Hold the ports in reset
  // The units reset synchronously, so their registered valid bits still hold the state from
  // before the first reset cycle, and no answer or acknowledge may count during reset.
  logic tlb_req_ready;
  logic tlb_rsp_valid;
  logic mem_ready;

  assign tlb_req_ready = i_tlb_req_ready && i_rst_n;
  assign tlb_rsp_valid = i_tlb_rsp_valid && i_rst_n;
  assign mem_ready = i_mem_ready && i_rst_n;

  assign o_tlb_req_valid = tlb_req_valid && i_rst_n;
  assign o_xlate_valid = xlate_valid & {XLATE_PORTS{i_rst_n}};
  assign o_mem_valid = mem_valid && i_rst_n;

  avc_mau_intake u_intake (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_test_en         (i_test_en),
      .i_instr_valid     (i_instr_valid),
      .i_instr           (i_instr),
      .o_instr_ready     (o_instr_ready),
      .i_free_valid      (free_valid),
      .i_free_rec        (free_rec),
      .i_drain_killed    (drain_killed),
      .o_alloc           (alloc),
      .o_alloc_rec       (alloc_rec),
      .o_alloc_record    (alloc_record),
      .o_alloc_start_wait(alloc_start_wait),
      .o_start_valid     (start_valid),
      .o_start_rec       (start_rec),
      .o_start_addr      (start_addr),
      .o_error           (intake_error)
  );

  avc_mau_records u_records (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_test_en              (i_test_en),
      .i_alloc                (alloc),
      .i_alloc_rec            (alloc_rec),
      .i_alloc_record         (alloc_record),
      .i_alloc_start_wait     (alloc_start_wait),
      .i_start_valid          (start_valid),
      .i_start_rec            (start_rec),
      .i_start_addr           (start_addr),
      .o_free_valid           (free_valid),
      .o_free_rec             (free_rec),
      .i_kill_valid           (i_kill_valid),
      .i_kill_mask            (i_kill_mask),
      .i_ans_event_valid      (i_ans_event_valid),
      .i_ans_event            (i_ans_event),
      .i_irq_accept_valid     (i_irq_accept_valid),
      .i_irq_accept           (i_irq_accept),
      .i_rel_valid            (i_rel_valid),
      .i_rel                  (i_rel),
      .i_ret_valid            (i_ret_valid),
      .i_ret                  (i_ret),
      .i_walk_end             (walk_end),
      .i_walk_end_rec         (walk_end_rec),
      .i_xlate_rec_busy       (xlate_rec_busy),
      .i_access_rec_busy      (access_rec_busy),
      .i_opnd_rec_busy        (opnd_rec_busy),
      .o_rec                  (rec),
      .o_rec_state            (rec_state),
      .o_rec_older            (rec_older),
      .o_rec_kill_now         (rec_kill_now),
      .o_rec_stop_now         (rec_stop_now),
      .o_drain_killed         (drain_killed),
      .o_walk_valid           (walk_valid),
      .o_walk_rec             (walk_rec),
      .o_walk_next_valid      (walk_next_valid),
      .o_walk_next_rec        (walk_next_rec)
  );

  avc_mau_operand u_operand (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_test_en      (i_test_en),
      .i_opnd_valid   (i_opnd_valid),
      .i_opnd         (i_opnd),
      .o_opnd_ready   (o_opnd_ready),
      .i_alloc        (alloc),
      .i_alloc_rec    (alloc_rec),
      .i_alloc_record (alloc_record),
      .i_rec          (rec),
      .i_rec_state    (rec_state),
      .i_rec_older    (rec_older),
      .i_rec_kill_now (rec_kill_now),
      .i_rec_stop_now (rec_stop_now),
      .i_drain_killed (drain_killed),
      .i_walk_end     (walk_end),
      .i_walk_end_rec (walk_end_rec),
      .i_opnd_rec     (opnd_rec),
      .i_idx_req_valid(idx_req_valid),
      .i_idx_req_elem (idx_req_elem),
      .o_mask_valid   (mask_valid),
      .o_mask         (mask),
      .o_idx_valid    (idx_valid),
      .o_idx_value    (idx_value),
      .o_rec_busy     (opnd_rec_busy),
      .o_error        (operand_error)
  );

  avc_mau_walk u_walk (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_test_en        (i_test_en),
      .i_rec            (rec),
      .i_rec_state      (rec_state),
      .i_rec_kill_now   (rec_kill_now),
      .i_rec_stop_now   (rec_stop_now),
      .i_walk_valid     (walk_valid),
      .i_walk_rec       (walk_rec),
      .i_walk_next_valid(walk_next_valid),
      .i_walk_next_rec  (walk_next_rec),
      .o_walk_start     (walk_start),
      .o_walk_start_rec (walk_start_rec),
      .o_walk_end       (walk_end),
      .o_walk_end_rec   (walk_end_rec),
      .o_opnd_rec       (opnd_rec),
      .o_idx_req_valid  (idx_req_valid),
      .o_idx_req_elem   (idx_req_elem),
      .i_mask_valid     (mask_valid),
      .i_mask           (mask),
      .i_idx_valid      (idx_valid),
      .i_idx_value      (idx_value),
      .o_piece_valid    (piece_valid),
      .o_piece          (piece),
      .i_piece_ready    (piece_ready),
      .i_rec_fault_known(rec_fault_known)
  );

  avc_mau_xlate u_xlate (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_test_en        (i_test_en),
      .i_walk_start     (walk_start),
      .i_walk_start_rec (walk_start_rec),
      .i_piece_valid    (piece_valid),
      .i_piece          (piece),
      .o_piece_ready    (piece_ready),
      .o_rec_fault_known(rec_fault_known),
      .o_rec_busy       (xlate_rec_busy),
      .o_queue_push     (queue_push),
      .o_queue_piece    (queue_piece),
      .o_queue_slot     (queue_slot),
      .i_queue_ready    (queue_ready),
      .o_slot           (slot),
      .i_piece_pop      (piece_pop),
      .i_pop_slot       (pop_slot),
      .i_pop_lookup     (pop_lookup),
      .o_tlb_req_valid  (tlb_req_valid),
      .o_tlb_req        (o_tlb_req),
      .i_tlb_req_ready  (tlb_req_ready),
      .i_tlb_rsp_valid  (tlb_rsp_valid),
      .i_tlb_rsp        (i_tlb_rsp),
      .o_err_tlb_id     (err_tlb_id)
  );

  avc_mau_report u_report (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_en     (i_test_en),
      .i_entry_valid (entry_valid),
      .i_entry_piece (entry_piece),
      .i_entry_slot  (entry_slot),
      .i_head        (queue_head),
      .i_push        (queue_pushed),
      .i_push_index  (push_index),
      .i_pop         (piece_pop),
      .i_slot        (slot),
      .i_rec         (rec),
      .i_rec_state   (rec_state),
      .i_rec_kill_now(rec_kill_now),
      .i_rec_stop_now(rec_stop_now),
      .o_report_owed (report_owed),
      .o_xlate_valid (xlate_valid),
      .o_xlate       (o_xlate)
  );

  avc_mau_access u_access (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_test_en        (i_test_en),
      .i_queue_push     (queue_push),
      .i_queue_piece    (queue_piece),
      .i_queue_slot     (queue_slot),
      .o_queue_ready    (queue_ready),
      .i_slot           (slot),
      .i_rec            (rec),
      .i_rec_state      (rec_state),
      .i_rec_kill_now   (rec_kill_now),
      .i_rec_stop_now   (rec_stop_now),
      .i_alloc          (alloc),
      .i_alloc_rec      (alloc_rec),
      .i_xlate_rec_busy (xlate_rec_busy),
      .i_report_owed    (report_owed),
      .o_entry_valid    (entry_valid),
      .o_entry_piece    (entry_piece),
      .o_entry_slot     (entry_slot),
      .o_head           (queue_head),
      .o_push           (queue_pushed),
      .o_push_index     (push_index),
      .o_piece_pop      (piece_pop),
      .o_pop_slot       (pop_slot),
      .o_pop_lookup     (pop_lookup),
      .o_access_rec_busy(access_rec_busy),
      .o_mem_valid      (mem_valid),
      .o_mem            (o_mem),
      .i_mem_ready      (mem_ready),
      .o_err_handshake  (err_handshake)
  );

  // Gather the sticky error bits
  logic [MAU_ERR_W-1:0] error_pulse;
  logic [MAU_ERR_W-1:0] err_status_r;

  always_comb begin
    error_pulse = intake_error | operand_error;
    error_pulse[MERR_TLB_ID] = error_pulse[MERR_TLB_ID] || err_tlb_id;
    error_pulse[MERR_MEM_HANDSHAKE] = error_pulse[MERR_MEM_HANDSHAKE] || err_handshake;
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
  localparam int UNGATED_FLOPS = MAU_ERR_W;

  // verilator lint_off UNUSEDSIGNAL
  int unsigned total_flops;
  int unsigned enabled_flops;
  // verilator lint_on UNUSEDSIGNAL

  assign total_flops = UNGATED_FLOPS + u_intake.total_flops + u_records.total_flops
      + u_operand.total_flops + u_walk.total_flops + u_xlate.total_flops + u_report.total_flops
      + u_access.total_flops;
  assign enabled_flops = UNGATED_FLOPS + u_intake.enabled_flops + u_records.enabled_flops
      + u_operand.enabled_flops + u_walk.enabled_flops + u_xlate.enabled_flops
      + u_report.enabled_flops + u_access.enabled_flops;
`endif

  // Assertions
`ifndef SYNTHESIS
  a_outputs_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_instr_ready && !o_opnd_ready
      && !o_tlb_req_valid && o_xlate_valid == '0 && !o_mem_valid);

  a_error_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> ($past(
      o_err_status
  ) & ~o_err_status) == '0);

  a_tlb_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tlb_req_valid && !i_tlb_req_ready |=> o_tlb_req_valid && $stable(
      o_tlb_req
  ));

  a_memory_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_ready |-> o_mem_valid);

  a_memory_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_valid && !i_mem_ready ##1 (rec_kill_now | rec_stop_now) == '0
      |-> o_mem_valid && $stable(
      o_mem
  ));

  a_killed_record_issues_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_valid |-> !rec_kill_now[o_mem.rec] && !rec_state[o_mem.rec].dead);

  a_walk_serves_walk_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_end |-> walk_valid && walk_end_rec == walk_rec);
`endif

endmodule
