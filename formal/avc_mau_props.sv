// Memory address unit properties for simulation

module avc_mau_props
  import avc_pkg::*;
  import avc_mau_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Ports of the block
    input logic                          i_instr_valid,
    input mau_instr_t                    i_instr,
    input logic                          o_instr_ready,
    input logic                          o_tlb_req_valid,
    input tlb_req_t                      o_tlb_req,
    input logic                          i_tlb_req_ready,
    input logic                          i_tlb_rsp_valid,
    input tlb_rsp_t                      i_tlb_rsp,
    input logic        [XLATE_PORTS-1:0] o_xlate_valid,
    input xlate_t      [XLATE_PORTS-1:0] o_xlate,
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
    input logic                          o_mem_valid,
    input mem_access_t                   o_mem,
    input logic                          i_mem_ready,

    // Record allocation and release inside the block
    input logic       i_alloc,
    input rec_idx_t   i_alloc_rec,
    input rec_state_t i_rec_state[NUM_RECORDS]
);

  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_LOOKUPS-1:0] tlb_owed;
  logic [NUM_RECORDS-1:0] held;
  // verilator lint_on UNUSEDSIGNAL
  logic instr_stable;
  logic instr_tag_free;
  logic tlb_answer_owed;
  logic mem_ready_legal;
  logic retire_finished;
  logic kill_unreleased;
  logic release_rising;
  logic release_below_stop;
  logic report_once;
  logic report_complete;
  logic report_cutoff;
  logic access_limits;
  logic access_order;
  logic access_kill;
  // verilator lint_off UNUSEDSIGNAL
  logic finish_env;
  // verilator lint_on UNUSEDSIGNAL
  logic finish_in_time;
  logic [NUM_RECORDS-1:0] finish_done;

  avc_mau_track u_track (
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
      .i_alloc             (i_alloc),
      .i_alloc_rec         (i_alloc_rec),
      .i_rec_state         (i_rec_state),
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

  // Port rules that the proofs assume
  a_instr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) instr_stable);
  a_instr_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) instr_tag_free);
  a_tlb_answer_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tlb_answer_owed);
  a_mem_ready_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mem_ready_legal);
  a_retire_finished :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_finished);
  a_kill_unreleased :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kill_unreleased);
  a_release_rising :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_rising);
  a_release_below_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_below_stop);

  // Properties that the proofs check
  a_report_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_once);
  a_report_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_complete);
  a_report_cutoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_cutoff);
  a_access_limits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_limits);
  a_access_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_order);
  a_access_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_kill);
  a_finish_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish_in_time);

  // Instructions finished under the conditions of the bound
  c_finish_in_time :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) finish_done != '0);

  // Count the instructions that met the bound's conditions, and the least slack
  int finished_clean;
  int least_slack = -1;
  logic trace_finish;

  initial trace_finish = $test$plusargs("FINISH_TRACE");

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      int count;
      int least;
      count = finished_clean;
      least = least_slack;
      for (int r = 0; r < NUM_RECORDS; r++) begin
        if (finish_done[r]) begin
          int taken;
          int slack;
          taken = int'(u_track.finish_count_r[r]);
          slack = int'(u_track.finish_bound_r[r]) - taken;
          count++;
          if (least < 0 || slack < least) least = slack;
          if (trace_finish) begin
            $display("finish: tag %0d mode %0d nf %0d eew %0d vstart %0d evl %0d store %0d pieces %0d pages %0d took %0d bound %0d",
                     u_track.tag_r[r], u_track.mode_r[r], u_track.fields_r[r], u_track.width_log2_r[r],
                     u_track.vstart_r[r], u_track.evl_r[r], u_track.store_r[r], u_track.pieces_r[r],
                     u_track.pages_r[r], taken, u_track.finish_bound_r[r]);
          end
        end
      end
      finished_clean <= count;
      least_slack <= least;
    end
  end

  final begin
    if (finished_clean == 0) $display("finish bound: no instruction finished under its conditions");
    else
      $display("finish bound: %0d instructions finished under its conditions, least slack %0d cycles",
               finished_clean, least_slack);
  end

endmodule
