// Memory address unit testbench

`timescale 1ns / 1ps

module tb_mau;
  import avc_pkg::*;
  import avc_mau_pkg::*;
  import avc_mau_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.25ns;

  logic clk = 1'b1;
  mau_in_t in_bus;
  mau_out_t out_bus;

  always #(HALF_PERIOD) clk = ~clk;

  // Design under test
  avc_mau dut (
    .i_clk(clk),
    .i_rst_n(in_bus.rst_n),
    .i_test_en(in_bus.test_en),
    .i_instr_valid(in_bus.instr_valid),
    .i_instr(in_bus.instr),
    .o_instr_ready(out_bus.instr_ready),
    .i_opnd_valid(in_bus.opnd_valid),
    .i_opnd(in_bus.opnd),
    .o_opnd_ready(out_bus.opnd_ready),
    .o_tlb_req_valid(out_bus.tlb_req_valid),
    .o_tlb_req(out_bus.tlb_req),
    .i_tlb_req_ready(in_bus.tlb_req_ready),
    .i_tlb_rsp_valid(in_bus.tlb_rsp_valid),
    .i_tlb_rsp(in_bus.tlb_rsp),
    .o_xlate_valid(out_bus.xlate_valid),
    .o_xlate(out_bus.xlate),
    .i_kill_valid(in_bus.kill_valid),
    .i_kill_mask(in_bus.kill_mask),
    .i_ans_event_valid(in_bus.ans_event_valid),
    .i_ans_event(in_bus.ans_event),
    .i_irq_accept_valid(in_bus.irq_accept_valid),
    .i_irq_accept(in_bus.irq_accept),
    .i_rel_valid(in_bus.rel_valid),
    .i_rel(in_bus.rel),
    .i_ret_valid(in_bus.ret_valid),
    .i_ret(in_bus.ret),
    .o_mem_valid(out_bus.mem_valid),
    .o_mem(out_bus.mem),
    .i_mem_ready(in_bus.mem_ready),
    .o_err_status(out_bus.err_status)
  );

  // Test selection and the cycle loop
  initial begin
    string name;
    mau_test test;
    mau_env env;
    bit done;

    if (!$value$plusargs("TEST=%s", name)) name = "mau_random_mix";
    test = mau_test_registry::get(name);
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

    // Drive after the edge, let the outputs settle, answer the memory port, sample before the next edge
    forever begin
      @(negedge clk);
      env.probe = probe;
      env.observe(in_bus, out_bus);
      if (done || env.stop) break;
      @(posedge clk);
      #(HALF_PERIOD / 4);
      env.drive(in_bus);
      #(HALF_PERIOD / 4);
      in_bus.mem_ready = env.mem_ready(in_bus, out_bus);
    end
    void'(env.finish());
    $finish;
  end

  // Cover events inside the design
  // Full queues and lookup slot reuse show at no port, so the cover points read them here. The
  // assignments stay below the test process, so they leave the random seed of that process as it was.
  mau_probe_t probe;

  assign probe.records_full = !dut.free_valid;
  assign probe.slots_full = &dut.u_xlate.valid_r;
  assign probe.queue_full = &dut.entry_valid;
  assign probe.queue_busy = |dut.entry_valid;
  assign probe.slot_reuse = dut.u_xlate.use_slot && dut.u_xlate.hit;
  assign probe.slot_reuse_done = dut.u_xlate.done_r[dut.u_xlate.hit_id];
  assign probe.finish_clean = |dut.u_props.finish_done;

  // Operand unit inputs
  // The beat buffers show at no port either. The model rebuilds them from the operand unit's inputs
  // as the interface document names them, and checks ready against them in a kill broadcast cycle.
  assign probe.opnd_inputs = 1'b1;
  assign probe.alloc = dut.alloc;
  assign probe.alloc_rec = dut.alloc_rec;
  assign probe.opnd_rec = dut.opnd_rec;
  assign probe.idx_req_valid = dut.idx_req_valid;
  assign probe.idx_req_elem = dut.idx_req_elem;
  assign probe.walk_end = dut.walk_end;
  assign probe.walk_end_rec = dut.walk_end_rec;
  assign probe.rec_kill_now = dut.rec_kill_now;
  assign probe.rec_stop_now = dut.rec_stop_now;
endmodule
