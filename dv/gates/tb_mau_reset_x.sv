// Reset of a memory address unit netlist from unknown state

`timescale 1ns / 1ps

module tb_mau_reset_x;
  import avc_pkg::*;
  import avc_mau_pkg::*;

  localparam realtime HALF_PERIOD = 1.25ns;

  logic clk = 1'b1;
  int reset_cycles = 2;
  int idle_cycles = 16;
  int errors = 0;
  int cycle = 0;

  // Inputs
  logic rst_n;
  logic test_en;
  logic instr_valid;
  mau_instr_t instr;
  logic opnd_valid;
  mau_operand_t opnd;
  logic tlb_req_ready;
  logic tlb_rsp_valid;
  tlb_rsp_t tlb_rsp;
  logic kill_valid;
  logic [NUM_ENTRIES-1:0] kill_mask;
  logic ans_event_valid;
  answer_t ans_event;
  logic irq_accept_valid;
  irq_accept_t irq_accept;
  logic rel_valid;
  release_t rel;
  logic ret_valid;
  retire_t ret;
  logic mem_ready;

  // Outputs
  logic instr_ready;
  logic opnd_ready;
  logic tlb_req_valid;
  tlb_req_t tlb_req;
  logic [XLATE_PORTS-1:0] xlate_valid;
  xlate_t [XLATE_PORTS-1:0] xlate;
  logic mem_valid;
  mem_access_t mem;
  logic [MAU_ERR_W-1:0] err_status;

  always #(HALF_PERIOD) clk = ~clk;

  avc_mau dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_test_en(test_en),
      .i_instr_valid(instr_valid),
      .i_instr(instr),
      .o_instr_ready(instr_ready),
      .i_opnd_valid(opnd_valid),
      .i_opnd(opnd),
      .o_opnd_ready(opnd_ready),
      .o_tlb_req_valid(tlb_req_valid),
      .o_tlb_req(tlb_req),
      .i_tlb_req_ready(tlb_req_ready),
      .i_tlb_rsp_valid(tlb_rsp_valid),
      .i_tlb_rsp(tlb_rsp),
      .o_xlate_valid(xlate_valid),
      .o_xlate(xlate),
      .i_kill_valid(kill_valid),
      .i_kill_mask(kill_mask),
      .i_ans_event_valid(ans_event_valid),
      .i_ans_event(ans_event),
      .i_irq_accept_valid(irq_accept_valid),
      .i_irq_accept(irq_accept),
      .i_rel_valid(rel_valid),
      .i_rel(rel),
      .i_ret_valid(ret_valid),
      .i_ret(ret),
      .o_mem_valid(mem_valid),
      .o_mem(mem),
      .i_mem_ready(mem_ready),
      .o_err_status(err_status)
  );

  // Drive every input but the clock, reset and test enable unknown
  task automatic drive_unknown();
    instr_valid = 'x;
    instr = 'x;
    opnd_valid = 'x;
    opnd = 'x;
    tlb_req_ready = 'x;
    tlb_rsp_valid = 'x;
    tlb_rsp = 'x;
    kill_valid = 'x;
    kill_mask = 'x;
    ans_event_valid = 'x;
    ans_event = 'x;
    irq_accept_valid = 'x;
    irq_accept = 'x;
    rel_valid = 'x;
    rel = 'x;
    ret_valid = 'x;
    ret = 'x;
    mem_ready = 'x;
  endtask

  // Lower every valid and acknowledge and leave the payloads unknown
  task automatic drive_idle();
    instr_valid = 1'b0;
    opnd_valid = 1'b0;
    tlb_req_ready = 1'b1;
    tlb_rsp_valid = 1'b0;
    kill_valid = 1'b0;
    ans_event_valid = 1'b0;
    irq_accept_valid = 1'b0;
    rel_valid = 1'b0;
    ret_valid = 1'b0;
    mem_ready = 1'b0;
  endtask

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // Ready and valid outputs must be low in a reset cycle
  function automatic void check_low();
    if (instr_ready !== 1'b0) fail($sformatf("o_instr_ready is %b", instr_ready));
    if (opnd_ready !== 1'b0) fail($sformatf("o_opnd_ready is %b", opnd_ready));
    if (tlb_req_valid !== 1'b0) fail($sformatf("o_tlb_req_valid is %b", tlb_req_valid));
    if (xlate_valid !== '0) fail($sformatf("o_xlate_valid is %b", xlate_valid));
    if (mem_valid !== 1'b0) fail($sformatf("o_mem_valid is %b", mem_valid));
  endfunction

  // Every control output must be known, every valid low and no error raised
  // An idle block accepts an instruction from the first cycle after reset.
  function automatic void check_known();
    if (instr_ready !== 1'b1) fail($sformatf("o_instr_ready is %b", instr_ready));
    if ($isunknown(opnd_ready)) fail($sformatf("o_opnd_ready is %b", opnd_ready));
    if (tlb_req_valid !== 1'b0) fail($sformatf("o_tlb_req_valid is %b", tlb_req_valid));
    if (xlate_valid !== '0) fail($sformatf("o_xlate_valid is %b", xlate_valid));
    if (mem_valid !== 1'b0) fail($sformatf("o_mem_valid is %b", mem_valid));
    if (err_status !== '0) fail($sformatf("o_err_status is %b", err_status));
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
      check_low();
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
