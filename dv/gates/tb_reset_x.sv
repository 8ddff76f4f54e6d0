// Reset of a netlist from unknown state

`timescale 1ns / 1ps

module tb_reset_x;
  import avc_pkg::*;

  localparam realtime HALF_PERIOD = 1.25ns;

  logic clk = 1'b1;
  int reset_cycles = 2;
  int idle_cycles = 16;
  int errors = 0;
  int cycle = 0;

  // Inputs
  logic rst_n;
  logic test_en;
  logic disp_valid;
  dispatch_t disp;
  logic resolve_valid;
  scalar_tag_t resolve_stag;
  logic flush_valid;
  scalar_tag_t flush_stag;
  logic [NUM_FUS-1:0] wr_req_valid;
  write_req_t [NUM_FUS-1:0] wr_req;
  logic [NUM_FUS-1:0] cpl_valid;
  complete_t [NUM_FUS-1:0] cpl;
  logic [XLATE_PORTS-1:0] xlate_valid;
  xlate_t [XLATE_PORTS-1:0] xlate;
  logic flagq_valid;
  scalar_tag_t flagq_stag;
  logic irq_pending;
  logic wake_valid;
  wake_t wake;
  logic [NUM_FUS-1:0] fu_ce_ack;
  logic [NUM_LANES-1:0] lane_ce_ack;

  // Outputs
  logic disp_ready;
  vcu_tag_t disp_tag;
  logic [NUM_FUS-1:0] wr_grant;
  logic [NUM_FUS-1:0][VL_W-1:0] wr_elem_limit;
  logic ans_valid;
  scalar_tag_t ans_stag;
  logic ans_event_valid;
  answer_t ans_event;
  logic ret_valid;
  retire_t ret;
  logic kill_valid;
  logic [NUM_ENTRIES-1:0] kill_mask;
  logic rel_valid;
  release_t rel;
  logic [NUM_ENTRIES-1:0] chain_live;
  logic [NUM_ENTRIES-1:0][MAX_GROUPS-1:0] chain_groups;
  logic flagq_settled;
  logic irq_accept_valid;
  irq_accept_t irq_accept;
  logic [NUM_FUS-1:0] fu_ce_req;
  logic [NUM_LANES-1:0] lane_ce_req;
  logic [ERR_W-1:0] err_status;

  always #(HALF_PERIOD) clk = ~clk;

  avc_vcu dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_test_en(test_en),
      .i_disp_valid(disp_valid),
      .i_disp(disp),
      .o_disp_ready(disp_ready),
      .o_disp_tag(disp_tag),
      .i_resolve_valid(resolve_valid),
      .i_resolve_stag(resolve_stag),
      .i_flush_valid(flush_valid),
      .i_flush_stag(flush_stag),
      .i_wr_req_valid(wr_req_valid),
      .i_wr_req(wr_req),
      .o_wr_grant(wr_grant),
      .o_wr_elem_limit(wr_elem_limit),
      .i_cpl_valid(cpl_valid),
      .i_cpl(cpl),
      .i_xlate_valid(xlate_valid),
      .i_xlate(xlate),
      .o_ans_valid(ans_valid),
      .o_ans_stag(ans_stag),
      .o_ans_event_valid(ans_event_valid),
      .o_ans_event(ans_event),
      .o_ret_valid(ret_valid),
      .o_ret(ret),
      .o_kill_valid(kill_valid),
      .o_kill_mask(kill_mask),
      .o_rel_valid(rel_valid),
      .o_rel(rel),
      .o_chain_live(chain_live),
      .o_chain_groups(chain_groups),
      .i_flagq_valid(flagq_valid),
      .i_flagq_stag(flagq_stag),
      .o_flagq_settled(flagq_settled),
      .i_irq_pending(irq_pending),
      .o_irq_accept_valid(irq_accept_valid),
      .o_irq_accept(irq_accept),
      .i_wake_valid(wake_valid),
      .i_wake(wake),
      .o_fu_ce_req(fu_ce_req),
      .i_fu_ce_ack(fu_ce_ack),
      .o_lane_ce_req(lane_ce_req),
      .i_lane_ce_ack(lane_ce_ack),
      .o_err_status(err_status)
  );

  // Drive every input but the clock, reset and test enable unknown
  task automatic drive_unknown();
    disp_valid = 'x;
    disp = 'x;
    resolve_valid = 'x;
    resolve_stag = 'x;
    flush_valid = 'x;
    flush_stag = 'x;
    wr_req_valid = 'x;
    wr_req = 'x;
    cpl_valid = 'x;
    cpl = 'x;
    xlate_valid = 'x;
    xlate = 'x;
    flagq_valid = 'x;
    flagq_stag = 'x;
    irq_pending = 'x;
    wake_valid = 'x;
    wake = 'x;
    fu_ce_ack = 'x;
    lane_ce_ack = 'x;
  endtask

  // Lower every valid, level and acknowledge and leave the payloads unknown
  // The dispatch payload is set to 0 because o_disp_ready reads it through
  // the lookup of the clocks that it needs.
  task automatic drive_idle();
    disp_valid = 1'b0;
    disp = '0;
    resolve_valid = 1'b0;
    flush_valid = 1'b0;
    wr_req_valid = '0;
    cpl_valid = '0;
    xlate_valid = '0;
    flagq_valid = 1'b0;
    irq_pending = 1'b0;
    wake_valid = 1'b0;
    fu_ce_ack = '0;
    lane_ce_ack = '0;
  endtask

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // Ready, valid, grant, request and accept outputs must be low
  function automatic void check_low();
    if (disp_ready !== 1'b0) fail($sformatf("o_disp_ready is %b", disp_ready));
    if (ans_valid !== 1'b0) fail($sformatf("o_ans_valid is %b", ans_valid));
    if (ans_event_valid !== 1'b0) fail($sformatf("o_ans_event_valid is %b", ans_event_valid));
    if (ret_valid !== 1'b0) fail($sformatf("o_ret_valid is %b", ret_valid));
    if (kill_valid !== 1'b0) fail($sformatf("o_kill_valid is %b", kill_valid));
    if (rel_valid !== 1'b0) fail($sformatf("o_rel_valid is %b", rel_valid));
    if (irq_accept_valid !== 1'b0) fail($sformatf("o_irq_accept_valid is %b", irq_accept_valid));
    if (wr_grant !== '0) fail($sformatf("o_wr_grant is %b", wr_grant));
    if (fu_ce_req !== '0) fail($sformatf("o_fu_ce_req is %b", fu_ce_req));
    if (lane_ce_req !== '0) fail($sformatf("o_lane_ce_req is %b", lane_ce_req));
  endfunction

  // Every control output must be known, and every valid low
  function automatic void check_known();
    if ($isunknown(disp_ready)) fail($sformatf("o_disp_ready is %b", disp_ready));
    if (ans_valid !== 1'b0) fail($sformatf("o_ans_valid is %b", ans_valid));
    if (ans_event_valid !== 1'b0) fail($sformatf("o_ans_event_valid is %b", ans_event_valid));
    if (ret_valid !== 1'b0) fail($sformatf("o_ret_valid is %b", ret_valid));
    if (kill_valid !== 1'b0) fail($sformatf("o_kill_valid is %b", kill_valid));
    if (rel_valid !== 1'b0) fail($sformatf("o_rel_valid is %b", rel_valid));
    if (irq_accept_valid !== 1'b0) fail($sformatf("o_irq_accept_valid is %b", irq_accept_valid));
    if (wr_grant !== '0) fail($sformatf("o_wr_grant is %b", wr_grant));
    if ($isunknown(fu_ce_req)) fail($sformatf("o_fu_ce_req is %b", fu_ce_req));
    if ($isunknown(lane_ce_req)) fail($sformatf("o_lane_ce_req is %b", lane_ce_req));
    if ($isunknown(disp_tag)) fail($sformatf("o_disp_tag is %b", disp_tag));
    if ($isunknown(chain_live)) fail($sformatf("o_chain_live is %b", chain_live));
    if ($isunknown(flagq_settled)) fail($sformatf("o_flagq_settled is %b", flagq_settled));
    if ($isunknown(err_status)) fail($sformatf("o_err_status is %b", err_status));
  endfunction

  initial begin
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    void'($value$plusargs("IDLE_CYCLES=%d", idle_cycles));
    if (reset_cycles < 2) $fatal(1, "TEST FAILED: RESET_CYCLES must be 2 or more");
    $display("reset from unknown state: %0d reset cycles, %0d idle cycles", reset_cycles,
             idle_cycles);

    // Hold reset with every other input unknown
    rst_n   = 1'b0;
    test_en = 1'b0;
    drive_unknown();
    for (cycle = 0; cycle < reset_cycles; cycle++) begin
      @(negedge clk);
      if (cycle > 0) check_low();
      @(posedge clk);
      #(HALF_PERIOD / 2);
    end

    // Leave reset with idle inputs
    rst_n = 1'b1;
    drive_idle();
    for (; cycle < reset_cycles + idle_cycles; cycle++) begin
      @(negedge clk);
      check_known();
      @(posedge clk);
      #(HALF_PERIOD / 2);
    end

    if (errors == 0) begin
      $display("every control output known after %0d reset cycles", reset_cycles);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d checks failed", errors);
    end
    $finish;
  end
endmodule
