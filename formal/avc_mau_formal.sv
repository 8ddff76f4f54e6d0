// Formal harness of the reduced memory address unit

module avc_mau_formal
  import avc_pkg::*;
  import avc_mau_pkg::*;
// The element count shadows the package size that gives its default.
/* verilator lint_off VARHIDDEN */
#(
    parameter int MAX_ELEMS  = 8,
    parameter int STEP_BOUND = 8,
    parameter int FINISH_ELEMS = 2
)
/* verilator lint_on VARHIDDEN */
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input logic         i_instr_valid,
    input mau_instr_t   i_instr,
    input logic         i_opnd_valid,
    input mau_operand_t i_opnd,
    input logic         i_tlb_req_ready,
    input logic         i_tlb_rsp_valid,
    input tlb_rsp_t     i_tlb_rsp,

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

    input logic i_mem_ready
);

  // Block outputs
  logic o_instr_ready;
  logic o_opnd_ready;
  logic o_tlb_req_valid;
  tlb_req_t o_tlb_req;
  logic [XLATE_PORTS-1:0] o_xlate_valid;
  xlate_t [XLATE_PORTS-1:0] o_xlate;
  logic o_mem_valid;
  mem_access_t o_mem;
  logic [MAU_ERR_W-1:0] o_err_status;

  avc_mau dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_test_en         (i_test_en),
      .i_instr_valid     (i_instr_valid),
      .i_instr           (i_instr),
      .o_instr_ready     (o_instr_ready),
      .i_opnd_valid      (i_opnd_valid),
      .i_opnd            (i_opnd),
      .o_opnd_ready      (o_opnd_ready),
      .o_tlb_req_valid   (o_tlb_req_valid),
      .o_tlb_req         (o_tlb_req),
      .i_tlb_req_ready   (i_tlb_req_ready),
      .i_tlb_rsp_valid   (i_tlb_rsp_valid),
      .i_tlb_rsp         (i_tlb_rsp),
      .o_xlate_valid     (o_xlate_valid),
      .o_xlate           (o_xlate),
      .i_kill_valid      (i_kill_valid),
      .i_kill_mask       (i_kill_mask),
      .i_ans_event_valid (i_ans_event_valid),
      .i_ans_event       (i_ans_event),
      .i_irq_accept_valid(i_irq_accept_valid),
      .i_irq_accept      (i_irq_accept),
      .i_rel_valid       (i_rel_valid),
      .i_rel             (i_rel),
      .i_ret_valid       (i_ret_valid),
      .i_ret             (i_ret),
      .o_mem_valid       (o_mem_valid),
      .o_mem             (o_mem),
      .i_mem_ready       (i_mem_ready),
      .o_err_status      (o_err_status)
  );

  // Shadow of the records
  logic instr_stable;
  logic instr_tag_free;
  logic tlb_answer_owed;
  logic mem_ready_legal;
  logic retire_finished;
  logic kill_unreleased;
  logic release_rising;
  logic release_below_stop;
  logic [NUM_LOOKUPS-1:0] tlb_owed;
  logic [NUM_RECORDS-1:0] held;
  logic report_once;
  logic report_complete;
  logic report_cutoff;
  logic access_limits;
  logic access_order;
  logic access_kill;
  logic finish_env;
  logic finish_in_time;
  logic [NUM_RECORDS-1:0] finish_done;

  avc_mau_track #(
      .MAX_ELEMS(MAX_ELEMS)
  ) u_track (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_instr_valid       (i_instr_valid),
      .i_instr             (i_instr),
      .o_instr_ready       (o_instr_ready),
      .o_tlb_req_valid     (o_tlb_req_valid),
      .o_tlb_req           (o_tlb_req),
      .i_tlb_req_ready     (i_tlb_req_ready),
      .i_tlb_rsp_valid     (i_tlb_rsp_valid),
      .i_tlb_rsp           (i_tlb_rsp),
      .o_xlate_valid       (o_xlate_valid),
      .o_xlate             (o_xlate),
      .i_kill_valid        (i_kill_valid),
      .i_kill_mask         (i_kill_mask),
      .i_ans_event_valid   (i_ans_event_valid),
      .i_ans_event         (i_ans_event),
      .i_irq_accept_valid  (i_irq_accept_valid),
      .i_irq_accept        (i_irq_accept),
      .i_rel_valid         (i_rel_valid),
      .i_rel               (i_rel),
      .i_ret_valid         (i_ret_valid),
      .i_ret               (i_ret),
      .o_mem_valid         (o_mem_valid),
      .o_mem               (o_mem),
      .i_mem_ready         (i_mem_ready),
      .i_alloc             (dut.alloc),
      .i_alloc_rec         (dut.alloc_rec),
      .i_rec_state         (dut.rec_state),
      .o_instr_stable      (instr_stable),
      .o_instr_tag_free    (instr_tag_free),
      .o_tlb_answer_owed   (tlb_answer_owed),
      .o_mem_ready_legal   (mem_ready_legal),
      .o_retire_finished   (retire_finished),
      .o_kill_unreleased   (kill_unreleased),
      .o_release_rising    (release_rising),
      .o_release_below_stop(release_below_stop),
      .o_tlb_owed          (tlb_owed),
      .o_held              (held),
      .o_report_once       (report_once),
      .o_report_complete   (report_complete),
      .o_report_cutoff     (report_cutoff),
      .o_access_limits     (access_limits),
      .o_access_order      (access_order),
      .o_access_kill       (access_kill),
      .o_finish_env        (finish_env),
      .o_finish_in_time    (finish_in_time),
      .o_finish_done       (finish_done)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assume property (@(posedge i_clk) i_rst_n == started_r);

  // Clock gates in function mode ("i_test_en", low in function)
  assume property (@(posedge i_clk) !i_test_en);

  // Port rules of the interface chapter
  // Instructions: stable until taken unless killed
  assume property (@(posedge i_clk) !i_rst_n || instr_stable);
  // VCU notices: a tag is live in at most one record
  assume property (@(posedge i_clk) !i_rst_n || instr_tag_free);
  // TLB port: every answer is for an owed request
  assume property (@(posedge i_clk) !i_rst_n || tlb_answer_owed);
  // Memory accesses: ready only with valid
  assume property (@(posedge i_clk) !i_rst_n || mem_ready_legal);
  // VCU notices: retire after the last report or a stop
  assume property (@(posedge i_clk) !i_rst_n || retire_finished);
  // VCU notices: no kill of a released store
  assume property (@(posedge i_clk) !i_rst_n || kill_unreleased);
  // VCU notices: release limits only rise
  assume property (@(posedge i_clk) !i_rst_n || release_rising);
  // VCU notices: nothing released at or above a stop or a reported fault
  assume property (@(posedge i_clk) !i_rst_n || release_below_stop);

  // Reduced input space: short vectors, no operand beats
  // Masked and indexed instructions owe operand beats, which this harness does not model, so the
  // operand port stays idle and those shapes are left to simulation.
  assume property (@(posedge i_clk) !i_instr_valid || i_instr.evl <= VL_W'(MAX_ELEMS));
  assume property (@(posedge i_clk) !i_instr_valid || !i_instr.masked);
  assume property (@(posedge i_clk) !i_instr_valid || i_instr.mem_mode != MEM_INDEXED);
  assume property (@(posedge i_clk) !i_opnd_valid);

`ifdef PROGRESS
  // Cooperative environment: lookups answered at once, memory always ready, no notices, loads
  assume property (@(posedge i_clk) !i_rst_n || i_tlb_req_ready);
  assume property (@(posedge i_clk) !i_rst_n || tlb_owed == '0 || i_tlb_rsp_valid);
  assume property (@(posedge i_clk) !i_rst_n || !o_mem_valid || i_mem_ready);
  assume property (@(posedge i_clk) !i_kill_valid && !i_ans_event_valid && !i_irq_accept_valid);
  assume property (@(posedge i_clk) !i_rel_valid && !i_ret_valid);
  assume property (@(posedge i_clk) !i_instr_valid || !i_instr.store);

  // Count the cycles without a step while a record is held
  logic [NUM_RECORDS-1:0] rec_valid;
  logic step;
  logic [$clog2(STEP_BOUND+1)-1:0] idle_r;

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) rec_valid[r] = dut.rec_state[r].valid;
  end

  assign step = (o_tlb_req_valid && i_tlb_req_ready) || o_xlate_valid != '0
      || (o_mem_valid && i_mem_ready) || (dut.piece_valid && dut.piece_ready)
      || (held & ~rec_valid) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || step || held == '0) idle_r <= '0;
    else if (idle_r != STEP_BOUND) idle_r <= idle_r + 1'b1;
  end

  a_progress :
  assert property (@(posedge i_clk) !i_rst_n || idle_r != STEP_BOUND);
`endif

  // Properties, one a task
`ifdef CHECK_REPORT_ONCE
  a_report_once :
  assert property (@(posedge i_clk) !i_rst_n || report_once);
`endif
`ifdef CHECK_REPORT_COMPLETE
  a_report_complete :
  assert property (@(posedge i_clk) !i_rst_n || report_complete);
`endif
`ifdef CHECK_REPORT_CUTOFF
  a_report_cutoff :
  assert property (@(posedge i_clk) !i_rst_n || report_cutoff);
`endif
`ifdef REPORT_INVARIANTS
  // Invariants of the report tasks, proved with them
  avc_mau_inv_report u_inv_report (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_held         (u_track.held_r),
      .i_tag          (u_track.tag_r),
      .i_retired      (u_track.retired_r),
      .i_dead         (u_track.dead_r),
      .i_stop_valid   (u_track.stop_valid_r),
      .i_stop         (u_track.stop_r),
      .i_kill_age     (u_track.kill_age_r),
      .i_drain_count  (dut.u_records.drain_count_r),
      .i_drain_mask   (dut.u_records.drain_mask_r),
      .i_rec          (dut.rec),
      .i_rec_state    (dut.rec_state),
      .i_rec_older    (dut.rec_older),
      .i_walk_valid   (dut.walk_valid),
      .i_walk_rec     (dut.walk_rec),
      .i_walk_busy    (dut.u_walk.busy_r),
      .i_walk_busy_rec(dut.u_walk.rec_r),
      .i_queue_head   (dut.u_access.head_r),
      .i_queue_tail   (dut.u_access.tail_r),
      .i_queue_count  (dut.u_access.count_r),
      .i_entry_valid  (dut.entry_valid),
      .i_entry_piece  (dut.entry_piece),
      .i_report_owed  (dut.report_owed),
      .i_report_valid (dut.u_report.report_valid_r),
      .i_report_rec   (dut.u_report.report_rec_r),
      .i_report       (o_xlate)
  );
`endif
`ifdef CHECK_ACCESS_LIMITS
  a_access_limits :
  assert property (@(posedge i_clk) !i_rst_n || access_limits);
`endif
`ifdef CHECK_LIMIT_PIPELINE
`define AVC_MAU_INV_ACCESS
`define AVC_MAU_INV_ORDER
`define AVC_MAU_INV_LIMITS
`endif
`ifdef CHECK_ACCESS_WITHIN
  a_access_within :
  assert property (@(posedge i_clk) !i_rst_n || u_track.access_within);
`define AVC_MAU_INV_ACCESS
`define AVC_MAU_INV_ORDER
`define AVC_MAU_INV_LIMITS
`endif
`ifdef CHECK_ACCESS_ORDER
  a_access_order :
  assert property (@(posedge i_clk) !i_rst_n || access_order);
`define AVC_MAU_INV_ACCESS
`define AVC_MAU_INV_ORDER
`endif
`ifdef CHECK_ACCESS_KILL
  a_access_kill :
  assert property (@(posedge i_clk) !i_rst_n || access_kill);
`define AVC_MAU_INV_ACCESS
`endif

`ifdef AVC_MAU_INV_ACCESS
  // Strengthen the induction
  logic records_match;
  logic order_consistent;
  logic walk_held;
  logic queue_window;
  logic queue_records;
  logic out_entry;
  logic older_match;
  logic walk_cursor;
  logic walk_ahead;
  logic queue_sorted;
  logic issue_split;
  logic pending_after_issued;
  logic unwalked_empty;
  logic younger_waits;
  logic passed_done;

  avc_mau_inv_access u_inv_access (
      .i_rec                 (dut.rec),
      .i_rec_state           (dut.rec_state),
      .i_rec_older           (dut.rec_older),
      .i_start_ready         (dut.u_records.start_ready_r),
      .i_walk_busy           (dut.u_walk.busy_r),
      .i_walk_rec            (dut.u_walk.rec_r),
      .i_walk_valid          (dut.walk_valid),
      .i_walk_oldest         (dut.walk_rec),
      .i_walk_cur_valid      (dut.u_walk.cur_valid_r),
      .i_walk_piece          (dut.u_walk.piece),
      .i_walk_cur_elem       (dut.u_walk.cur_elem_r),
      .i_walk_cur_field      (dut.u_walk.cur_field_r),
      .i_walk_offset         (dut.u_walk.cur_addr_r[BLOCK_W-1:0]),
      .i_walk_misaligned     (dut.u_walk.misaligned_r),
      .i_walk_seg_off        (dut.u_walk.seg_off_r),
      .i_walk_seg_word       (dut.u_walk.seg_word_r),
      .i_walk_seg            (dut.u_walk.seg_r),
      .i_walk_word           (dut.u_walk.word_r),
      .i_walk_remain         (dut.u_walk.rem_r),
      .i_walk_gen_elem       (dut.u_walk.gen_elem_r),
      .i_walk_gen_left       (dut.u_walk.gen_left_r),
      .i_walk_prep           (dut.u_walk.prep_r),
      .i_walk_prep_offset    (dut.u_walk.prep_offset_r),
      .i_entry_valid         (dut.entry_valid),
      .i_entry_done          (dut.u_access.done_r),
      .i_entry_piece         (dut.entry_piece),
      .i_head                (dut.queue_head),
      .i_tail                (dut.push_index),
      .i_issue               (dut.u_access.issue_r),
      .i_count               (dut.u_access.count_r),
      .i_out_valid           (dut.u_access.out_valid_r),
      .i_out                 (dut.u_access.out_r),
      .i_out_index           (dut.u_access.out_index_r),
      .i_held                (u_track.held_r),
      .i_tag                 (u_track.tag_r),
      .i_dead                (u_track.dead_r),
      .i_retired             (u_track.retired_r),
      .i_issued_valid        (u_track.issued_valid_r),
      .i_last_elem           (u_track.last_elem_r),
      .i_last_field          (u_track.last_field_r),
      .i_passed              (u_track.passed_r),
      .i_shadow_older        (u_track.older_r),
      .o_records_match       (records_match),
      .o_order_consistent    (order_consistent),
      .o_walk_held           (walk_held),
      .o_queue_window        (queue_window),
      .o_queue_records       (queue_records),
      .o_out_entry           (out_entry),
      .o_older_match         (older_match),
      .o_walk_cursor         (walk_cursor),
      .o_walk_ahead          (walk_ahead),
      .o_queue_sorted        (queue_sorted),
      .o_issue_split         (issue_split),
      .o_pending_after_issued(pending_after_issued),
      .o_unwalked_empty      (unwalked_empty),
      .o_younger_waits       (younger_waits),
      .o_passed_done         (passed_done)
  );

  a_records_match :
  assert property (@(posedge i_clk) !i_rst_n || records_match);
  a_order_consistent :
  assert property (@(posedge i_clk) !i_rst_n || order_consistent);
  a_walk_held :
  assert property (@(posedge i_clk) !i_rst_n || walk_held);
  a_queue_window :
  assert property (@(posedge i_clk) !i_rst_n || queue_window);
  a_queue_records :
  assert property (@(posedge i_clk) !i_rst_n || queue_records);
  a_out_entry :
  assert property (@(posedge i_clk) !i_rst_n || out_entry);
`endif

`ifdef AVC_MAU_INV_ORDER
  // Records keep the shapes that the harness presents and the intake accepts
  // This holds only under the assumptions above, which leave out masked and indexed
  // instructions and with them the index register, so simulation does not assert it.
  logic record_shape;

  always_comb begin
    record_shape = !dut.u_walk.idx_valid_r;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (dut.rec_state[r].valid && (dut.rec[r].masked
          || dut.rec[r].evl > VL_W'(MAX_ELEMS) || VL_W'(dut.rec[r].vstart) >= dut.rec[r].evl
          || !(dut.rec[r].mem_mode inside {MEM_UNIT, MEM_STRIDED, MEM_FOF, MEM_WHOLE, MEM_MASK})
          || (32'(dut.rec[r].evl) * (32'(dut.rec[r].nf_m1) + 1) << dut.rec[r].eew) > VLEN
          || (dut.rec[r].mem_mode inside {MEM_WHOLE, MEM_MASK} && dut.rec[r].nf_m1 != '0)
          || (dut.rec[r].mem_mode == MEM_MASK && dut.rec[r].eew != EEW_8))) begin
        record_shape = 1'b0;
      end
    end
  end

  a_record_shape :
  assert property (@(posedge i_clk) !i_rst_n || record_shape);
  a_older_match :
  assert property (@(posedge i_clk) !i_rst_n || older_match);
  a_walk_cursor :
  assert property (@(posedge i_clk) !i_rst_n || walk_cursor);
  a_walk_ahead :
  assert property (@(posedge i_clk) !i_rst_n || walk_ahead);
  a_queue_sorted :
  assert property (@(posedge i_clk) !i_rst_n || queue_sorted);
  a_issue_split :
  assert property (@(posedge i_clk) !i_rst_n || issue_split);
  a_pending_after_issued :
  assert property (@(posedge i_clk) !i_rst_n || pending_after_issued);
  a_unwalked_empty :
  assert property (@(posedge i_clk) !i_rst_n || unwalked_empty);
  a_younger_waits :
  assert property (@(posedge i_clk) !i_rst_n || younger_waits);
  a_passed_done :
  assert property (@(posedge i_clk) !i_rst_n || passed_done);
`endif

`ifdef FINISH
  // Conditions of the finish bound, short two-field instructions
  assume property (@(posedge i_clk) !i_rst_n || finish_env);
  assume property (@(posedge i_clk) !i_instr_valid || i_instr.evl <= VL_W'(FINISH_ELEMS));
  assume property (@(posedge i_clk) !i_instr_valid || i_instr.nf_m1 <= FIELD_W'(1));

  a_finish_in_time :
  assert property (@(posedge i_clk) !i_rst_n || finish_in_time);

  c_finish_done :
  cover property (@(posedge i_clk) i_rst_n && finish_done != '0);
  c_finish_store :
  cover property (@(posedge i_clk) i_rst_n && o_mem_valid && i_mem_ready && o_mem.store && o_mem.last);
`endif

`ifdef AVC_MAU_INV_LIMITS
  // Strengthen the limit induction
  logic shadow_fields;
  logic start_pending;
  logic limit_pipeline;
  logic walk_address;
  logic piece_offsets;
  logic out_bounds;

  avc_mau_inv_limits u_inv_limits (
      .i_rec           (dut.rec),
      .i_rec_state     (dut.rec_state),
      .i_start_ready   (dut.u_records.start_ready_r),
      .i_capture_valid (dut.u_intake.capture_valid_r),
      .i_capture_rec   (dut.u_intake.capture_rec_r),
      .i_product_valid (dut.u_intake.product_valid_r),
      .i_product_rec   (dut.u_intake.product_rec_r),
      .i_walk_busy     (dut.u_walk.busy_r),
      .i_walk_rec      (dut.u_walk.rec_r),
      .i_walk_cur_valid(dut.u_walk.cur_valid_r),
      .i_walk_misaligned(dut.u_walk.misaligned_r),
      .i_walk_addr     (dut.u_walk.cur_addr_r),
      .i_walk_cur_elem (dut.u_walk.cur_elem_r),
      .i_walk_cur_field(dut.u_walk.cur_field_r),
      .i_walk_gen_elem (dut.u_walk.gen_elem_r),
      .i_walk_piece    (dut.u_walk.piece),
      .i_entry_valid   (dut.entry_valid),
      .i_entry_done    (dut.u_access.done_r),
      .i_entry_piece   (dut.entry_piece),
      .i_out_valid     (dut.u_access.out_valid_r),
      .i_out           (dut.u_access.out_r),
      .i_stop_offset   (dut.u_access.stop_offset_r),
      .i_release_offset(dut.u_access.release_offset_r),
      .i_stop_end      (dut.u_access.stop_end_r),
      .i_release_end   (dut.u_access.release_end_r),
      .i_stop_seen     (dut.u_access.stop_seen_r),
      .i_stop_known    (dut.u_access.stop_known_r),
      .i_release_seen  (dut.u_access.release_seen_r),
      .i_release_known (dut.u_access.release_known_r),
      .i_held          (u_track.held_r),
      .i_store         (u_track.store_r),
      .i_contiguous    (u_track.contiguous_r),
      .i_width_log2    (u_track.width_log2_r),
      .i_fields        (u_track.fields_r),
      .i_vstart        (u_track.vstart_r),
      .i_evl           (u_track.evl_r),
      .i_stop_valid    (u_track.stop_valid_r),
      .i_stop          (u_track.stop_r),
      .i_release       (u_track.release_r),
      .i_access_hi     (u_track.access_hi),
      .o_shadow_fields (shadow_fields),
      .o_start_pending (start_pending),
      .o_limit_pipeline(limit_pipeline),
      .o_walk_address  (walk_address),
      .o_piece_offsets (piece_offsets),
      .o_out_bounds    (out_bounds)
  );

  a_shadow_fields :
  assert property (@(posedge i_clk) !i_rst_n || shadow_fields);
  a_start_pending :
  assert property (@(posedge i_clk) !i_rst_n || start_pending);
  a_limit_pipeline :
  assert property (@(posedge i_clk) !i_rst_n || limit_pipeline);
`ifdef CHECK_ACCESS_WITHIN
  a_walk_address :
  assert property (@(posedge i_clk) !i_rst_n || walk_address);
  a_piece_offsets :
  assert property (@(posedge i_clk) !i_rst_n || piece_offsets);
  a_out_bounds :
  assert property (@(posedge i_clk) !i_rst_n || out_bounds);
`endif
`endif

`ifdef COVER
  // Reachability
  cover property (@(posedge i_clk) i_rst_n && o_mem_valid && i_mem_ready);
  cover property (@(posedge i_clk) i_rst_n && o_xlate_valid != '0 && o_xlate[0].fault);
  cover property (@(posedge i_clk) i_rst_n && held == '1);
  cover property (@(posedge i_clk) i_rst_n && o_mem_valid && o_mem.store && i_mem_ready);
`endif

endmodule
