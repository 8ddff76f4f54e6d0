// Lane issue testbench

`timescale 1ns / 1ps

module tb_issue;
  import avc_pkg::*;
  import avc_mau_pkg::*;
  import avc_issue_pkg::*;
  import avc_issue_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.25ns;

  logic clk = 1'b1;
  issue_in_t in_bus;
  issue_out_t out_bus;

  always #(HALF_PERIOD) clk = ~clk;

  // Design under test
  avc_issue dut (
    .i_clk(clk),
    .i_rst_n(in_bus.rst_n),
    .i_test_en(in_bus.test_en),
    .i_disp_valid(in_bus.disp_valid),
    .i_disp(in_bus.disp),
    .o_step_valid(out_bus.step_valid),
    .o_step(out_bus.step),
    .i_step_ready(in_bus.step_ready),
    .i_cpl_valid(in_bus.cpl_valid),
    .i_cpl(in_bus.cpl),
    .i_kill_valid(in_bus.kill_valid),
    .i_kill_mask(in_bus.kill_mask),
    .i_ans_event_valid(in_bus.ans_event_valid),
    .i_ans_event(in_bus.ans_event),
    .i_irq_accept_valid(in_bus.irq_accept_valid),
    .i_irq_accept(in_bus.irq_accept),
    .i_ret_valid(in_bus.ret_valid),
    .i_ret(in_bus.ret),
    .o_rf_read_valid(out_bus.rf_read_valid),
    .o_rf_read_reg(out_bus.rf_read_reg),
    .i_rf_read_data(in_bus.rf_read_data),
    .o_opnd_valid(out_bus.opnd_valid),
    .o_opnd(out_bus.opnd),
    .i_opnd_ready(in_bus.opnd_ready),
    .o_err_status(out_bus.err_status)
  );

  // Test selection and the cycle loop
  initial begin
    string name;
    issue_test test;
    issue_env env;
    bit done;

    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    test = issue_test_registry::get(name);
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

    // Drive after the edge, sample before the next edge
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
