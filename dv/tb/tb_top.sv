// Andradite-VCU top-level testbench

`timescale 1ns / 1ps

module tb;
  import avc_pkg::*;
  import avc_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.25ns;

  logic clk = 1'b1;
  avc_in_t in_bus;
  avc_out_t out_bus;

  always #(HALF_PERIOD) clk = ~clk;

  // Design under test
  avc_vcu dut (
    .i_clk(clk),
    .i_rst_n(in_bus.rst_n),
    .i_test_en(in_bus.test_en),
    .i_disp_valid(in_bus.disp_valid),
    .i_disp(in_bus.disp),
    .o_disp_ready(out_bus.disp_ready),
    .o_disp_tag(out_bus.disp_tag),
    .i_resolve_valid(in_bus.resolve_valid),
    .i_resolve_stag(in_bus.resolve_stag),
    .i_flush_valid(in_bus.flush_valid),
    .i_flush_stag(in_bus.flush_stag),
    .i_wr_req_valid(in_bus.wr_req_valid),
    .i_wr_req(in_bus.wr_req),
    .o_wr_grant(out_bus.wr_grant),
    .o_wr_elem_limit(out_bus.wr_elem_limit),
    .i_cpl_valid(in_bus.cpl_valid),
    .i_cpl(in_bus.cpl),
    .i_xlate_valid(in_bus.xlate_valid),
    .i_xlate(in_bus.xlate),
    .o_ans_valid(out_bus.ans_valid),
    .o_ans_stag(out_bus.ans_stag),
    .o_ans_event_valid(out_bus.ans_event_valid),
    .o_ans_event(out_bus.ans_event),
    .o_ret_valid(out_bus.ret_valid),
    .o_ret(out_bus.ret),
    .o_kill_valid(out_bus.kill_valid),
    .o_kill_mask(out_bus.kill_mask),
    .o_rel_valid(out_bus.rel_valid),
    .o_rel(out_bus.rel),
    .o_chain_live(out_bus.chain_live),
    .o_chain_groups(out_bus.chain_groups),
    .i_flagq_valid(in_bus.flagq_valid),
    .i_flagq_stag(in_bus.flagq_stag),
    .o_flagq_settled(out_bus.flagq_settled),
    .i_irq_pending(in_bus.irq_pending),
    .o_irq_accept_valid(out_bus.irq_accept_valid),
    .o_irq_accept(out_bus.irq_accept),
    .i_wake_valid(in_bus.wake_valid),
    .i_wake(in_bus.wake),
    .o_fu_ce_req(out_bus.fu_ce_req),
    .i_fu_ce_ack(in_bus.fu_ce_ack),
    .o_lane_ce_req(out_bus.lane_ce_req),
    .i_lane_ce_ack(in_bus.lane_ce_ack),
    .o_err_status(out_bus.err_status)
  );

  // Test selection and the cycle loop
  initial begin
    string name;
    avc_test test;
    avc_env env;
    bit done;

    if (!$value$plusargs("TEST=%s", name)) name = "random_mix";
    test = avc_test_registry::get(name);
    if (test == null) $fatal(1, "TEST FAILED: unknown test %s", name);
    env = new(test);

    // Hold reset from time 0
    in_bus = '0;
    env.drive(in_bus);

    fork
      begin
        env.wait_reset_done();
        test.run(env);
        env.wait_idle();
        done = 1'b1;
      end
    join_none

    // Drive after the edge, sample before the next one
    forever begin
      @(negedge clk);
      env.observe(in_bus, out_bus);
      if (done || env.stop) break;
      @(posedge clk);
      #(HALF_PERIOD / 4);
      env.drive(in_bus);
    end
    void'(env.finish());
    $finish;
  end
endmodule
