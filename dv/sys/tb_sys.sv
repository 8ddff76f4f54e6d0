// VCU, memory address unit and issue block system testbench

`timescale 1ns / 1ps

module tb_sys;
  import avc_pkg::*;
  import avc_mau_pkg::*;
  import avc_issue_pkg::*;
  import avc_sys_vcu_pkg::*;
  import avc_mau_tb_pkg::*;
  import avc_sys_pkg::*;

  localparam realtime HALF_PERIOD = 1.25ns;

  logic clk = 1'b1;
  avc_in_t vcu_in;
  avc_out_t vcu_out;
  mau_in_t mau_in;
  mau_out_t mau_out;

  // Issue block ports; the stand-in model can take the place of the RTL's outputs
  bit through_issue;
  bit model_on;
  issue_out_t issue_rtl;
  issue_out_t model_out;
  issue_out_t issue_out;
  issue_disp_t disp_shape;
  issue_disp_t issue_disp;
  logic issue_disp_valid;
  logic [NUM_FUS-1:0] step_ready;
  logic [NUM_FUS-1:0] issue_cpl_valid;
  logic [VLEN-1:0] rf_read_data;
  logic opnd_valid;
  mau_operand_t opnd;

  always_comb begin
    issue_disp = disp_shape;
    issue_disp.tag = vcu_out.disp_tag;
  end
  assign issue_disp_valid = through_issue && !model_on && vcu_in.rst_n && vcu_in.disp_valid && vcu_out.disp_ready;
  assign issue_cpl_valid = through_issue && !model_on ? vcu_in.cpl_valid : '0;
  assign issue_out = model_on ? model_out : issue_rtl;
  assign opnd_valid = through_issue ? issue_out.opnd_valid : mau_in.opnd_valid;
  assign opnd = through_issue ? issue_out.opnd : mau_in.opnd;

  always #(HALF_PERIOD) clk = ~clk;

  // Commit logic
  avc_vcu dut (
    .i_clk(clk),
    .i_rst_n(vcu_in.rst_n),
    .i_test_en(vcu_in.test_en),
    .i_disp_valid(vcu_in.disp_valid),
    .i_disp(vcu_in.disp),
    .o_disp_ready(vcu_out.disp_ready),
    .o_disp_tag(vcu_out.disp_tag),
    .i_resolve_valid(vcu_in.resolve_valid),
    .i_resolve_stag(vcu_in.resolve_stag),
    .i_flush_valid(vcu_in.flush_valid),
    .i_flush_stag(vcu_in.flush_stag),
    .i_wr_req_valid(vcu_in.wr_req_valid),
    .i_wr_req(vcu_in.wr_req),
    .o_wr_grant(vcu_out.wr_grant),
    .o_wr_elem_limit(vcu_out.wr_elem_limit),
    .i_cpl_valid(vcu_in.cpl_valid),
    .i_cpl(vcu_in.cpl),
    .i_xlate_valid(vcu_in.xlate_valid),
    .i_xlate(vcu_in.xlate),
    .o_ans_valid(vcu_out.ans_valid),
    .o_ans_stag(vcu_out.ans_stag),
    .o_ans_event_valid(vcu_out.ans_event_valid),
    .o_ans_event(vcu_out.ans_event),
    .o_ret_valid(vcu_out.ret_valid),
    .o_ret(vcu_out.ret),
    .o_kill_valid(vcu_out.kill_valid),
    .o_kill_mask(vcu_out.kill_mask),
    .o_rel_valid(vcu_out.rel_valid),
    .o_rel(vcu_out.rel),
    .o_chain_live(vcu_out.chain_live),
    .o_chain_groups(vcu_out.chain_groups),
    .i_flagq_valid(vcu_in.flagq_valid),
    .i_flagq_stag(vcu_in.flagq_stag),
    .o_flagq_settled(vcu_out.flagq_settled),
    .i_irq_pending(vcu_in.irq_pending),
    .o_irq_accept_valid(vcu_out.irq_accept_valid),
    .o_irq_accept(vcu_out.irq_accept),
    .i_wake_valid(vcu_in.wake_valid),
    .i_wake(vcu_in.wake),
    .o_fu_ce_req(vcu_out.fu_ce_req),
    .i_fu_ce_ack(vcu_in.fu_ce_ack),
    .o_lane_ce_req(vcu_out.lane_ce_req),
    .i_lane_ce_ack(vcu_in.lane_ce_ack),
    .o_err_status(vcu_out.err_status)
  );

  // Memory address unit
  avc_mau mau (
    .i_clk(clk),
    .i_rst_n(mau_in.rst_n),
    .i_test_en(mau_in.test_en),
    .i_instr_valid(mau_in.instr_valid),
    .i_instr(mau_in.instr),
    .o_instr_ready(mau_out.instr_ready),
    .i_opnd_valid(opnd_valid),
    .i_opnd(opnd),
    .o_opnd_ready(mau_out.opnd_ready),
    .o_tlb_req_valid(mau_out.tlb_req_valid),
    .o_tlb_req(mau_out.tlb_req),
    .i_tlb_req_ready(mau_in.tlb_req_ready),
    .i_tlb_rsp_valid(mau_in.tlb_rsp_valid),
    .i_tlb_rsp(mau_in.tlb_rsp),
    .o_xlate_valid(mau_out.xlate_valid),
    .o_xlate(mau_out.xlate),
    .i_kill_valid(mau_in.kill_valid),
    .i_kill_mask(mau_in.kill_mask),
    .i_ans_event_valid(mau_in.ans_event_valid),
    .i_ans_event(mau_in.ans_event),
    .i_irq_accept_valid(mau_in.irq_accept_valid),
    .i_irq_accept(mau_in.irq_accept),
    .i_rel_valid(mau_in.rel_valid),
    .i_rel(mau_in.rel),
    .i_ret_valid(mau_in.ret_valid),
    .i_ret(mau_in.ret),
    .o_mem_valid(mau_out.mem_valid),
    .o_mem(mau_out.mem),
    .i_mem_ready(mau_in.mem_ready),
    .o_err_status(mau_out.err_status)
  );

  // Lane issue and chaining scoreboard
  avc_issue issue (
    .i_clk(clk),
    .i_rst_n(vcu_in.rst_n),
    .i_test_en(1'b0),
    .i_disp_valid(issue_disp_valid),
    .i_disp(issue_disp),
    .o_step_valid(issue_rtl.step_valid),
    .o_step(issue_rtl.step),
    .i_step_ready(step_ready),
    .i_cpl_valid(issue_cpl_valid),
    .i_cpl(vcu_in.cpl),
    .i_kill_valid(vcu_out.kill_valid),
    .i_kill_mask(vcu_out.kill_mask),
    .i_ans_event_valid(vcu_out.ans_event_valid),
    .i_ans_event(vcu_out.ans_event),
    .i_irq_accept_valid(vcu_out.irq_accept_valid),
    .i_irq_accept(vcu_out.irq_accept),
    .i_ret_valid(vcu_out.ret_valid),
    .i_ret(vcu_out.ret),
    .o_rf_read_valid(issue_rtl.rf_read_valid),
    .o_rf_read_reg(issue_rtl.rf_read_reg),
    .i_rf_read_data(rf_read_data),
    .o_opnd_valid(issue_rtl.opnd_valid),
    .o_opnd(issue_rtl.opnd),
    .i_opnd_ready(mau_out.opnd_ready),
    .o_err_status(issue_rtl.err_status)
  );

  // Memory address unit internals for its bench, as the MAU's own top connects them
  mau_probe_t probe;
  assign probe.records_full = !mau.free_valid;
  assign probe.slots_full = &mau.u_xlate.valid_r;
  assign probe.queue_full = &mau.entry_valid;
  assign probe.queue_busy = |mau.entry_valid;
  assign probe.slot_reuse = mau.u_xlate.use_slot && mau.u_xlate.hit;
  assign probe.slot_reuse_done = mau.u_xlate.done_r[mau.u_xlate.hit_id];
  assign probe.finish_clean = |mau.u_props.finish_done;
  assign probe.opnd_inputs = 1'b1;
  assign probe.alloc = mau.alloc;
  assign probe.alloc_rec = mau.alloc_rec;
  assign probe.opnd_rec = mau.opnd_rec;
  assign probe.idx_req_valid = mau.idx_req_valid;
  assign probe.idx_req_elem = mau.idx_req_elem;
  assign probe.walk_end = mau.walk_end;
  assign probe.walk_end_rec = mau.walk_end_rec;
  assign probe.rec_kill_now = mau.rec_kill_now;
  assign probe.rec_stop_now = mau.rec_stop_now;

  // Join the two sides: the VCU's notices feed the memory address unit, its reports the VCU
  function automatic void join_ports();
    mau_in.rst_n = vcu_in.rst_n;
    mau_in.kill_valid = vcu_out.kill_valid;
    mau_in.kill_mask = vcu_out.kill_mask;
    mau_in.ans_event_valid = vcu_out.ans_event_valid;
    mau_in.ans_event = vcu_out.ans_event;
    mau_in.irq_accept_valid = vcu_out.irq_accept_valid;
    mau_in.irq_accept = vcu_out.irq_accept;
    mau_in.rel_valid = vcu_out.rel_valid;
    mau_in.rel = vcu_out.rel;
    mau_in.ret_valid = vcu_out.ret_valid;
    mau_in.ret = vcu_out.ret;
  endfunction

  // Match a trap or trim with the lowest fault that the page map gives the instruction
  function automatic void check_event(mau_env menv, mau_vcu_follower follower, answer_t answer);
    mau_op op = follower.live_op(answer.tag, int'(answer.stag));
    int at = answer.kind == ANS_TRIM ? int'(answer.vl) : int'(answer.vstart);
    if (op == null || op.stopped) return;
    menv.sb.check(at == op.fault_elem && (answer.kind == ANS_TRIM
                  || answer.cause == op.elem_cause[at] && answer.tval == op.elem_tval[at]),
                  $sformatf("VCU %s at %0d cause %0d tval %h for %s, whose lowest fault is at %0d", answer.kind.name(),
                            at, answer.cause, answer.tval, op.name(), op.fault_elem));
    events_checked++;
  endfunction

  int events_checked;

  // Test selection and the cycle loop
  initial begin
    string name;
    avc_test test;
    avc_sys_test sys;
    avc_env env;
    mau_env menv;
    avc_sys_mau_test mtest;
    sys_data_test data;
    sys_issue_model stand_in;
    sys_entry entry;
    sys_vinstr current_op;
    mau_vcu_follower follower;
    sys_load_return loads;
    avc_instr accepted;
    mau_op op;
    bit done;
    bit vcu_clean;
    bit mau_clean;
    bit sys_trace;
    bit in_reset;

    mtest = new();
    if (!$value$plusargs("TEST=%s", name)) name = "sys_random_mem";
    test = avc_test_registry::get(name);
    if (test == null || !$cast(sys, test)) $fatal(1, "TEST FAILED: unknown system test %s", name);
    mtest.name = name;
    env = new(test);
    menv = new(mtest, 1'b1);
    sys.configure_mau(menv);
    menv.reset_left = 0;
    loads = new();
    loads.latency = menv.mem.return_latency;
    sys.loads = loads;
    void'($cast(follower, menv.vcu));

    // Programs checked on data run through the issue block, or its stand-in
    if ($cast(data, test)) begin
      through_issue = 1'b1;
      model_on = data.issue_model || $test$plusargs("ISSUE_MODEL");
      sys_trace = $test$plusargs("SYS_TRACE");
      data.attach(env, menv);
      data.bench.regs.trace = sys_trace;
      data.seq.trace = sys_trace;
      if (model_on) begin
        stand_in = new();
        $display("system: steps come from the bench's in-order stand-in, not the issue block");
      end
    end

    // Loads owe every access up to their stop, because the load FU waits for the data
    mau_op::load_ends_at_retire = 1'b0;

    // Hold reset from time 0
    vcu_in = '0;
    mau_in = '0;
    disp_shape = '0;
    step_ready = '0;
    model_out = '0;
    rf_read_data = '0;
    env.drive(vcu_in);
    menv.drive(mau_in);
    join_ports();

    fork
      begin
        env.wait_reset_done();
        test.run(env);
        env.wait_idle();
        while (menv.busy()) @(env.cycle_done);
        env.wait_cycles(30);
        done = 1'b1;
      end
    join_none

    forever begin
      @(negedge clk);
      accepted = (vcu_in.rst_n === 1'b1 && vcu_in.disp_valid === 1'b1 && vcu_out.disp_ready === 1'b1) ?
          env.scalar.current : null;

      // The units see this cycle's steps and the bench this cycle's notices before the VCU models
      if (through_issue && sys_trace) data.trace(env, vcu_in, vcu_out, mau_in, mau_out, issue_out, step_ready, accepted);
      if (through_issue) begin
        data.bench.cycle = env.cycle;
        data.seq.cycle = env.cycle;
        foreach (data.units[u]) begin
          data.units[u].step_valid = issue_out.step_valid[u];
          data.units[u].step = issue_out.step[u];
        end
        mau_in.opnd_valid = issue_out.opnd_valid;
        mau_in.opnd = issue_out.opnd;
        if (vcu_in.rst_n === 1'b1) begin
          data.check_beat(env, follower, issue_out, mau_out);
          data.bench.notices(vcu_out);
        end
      end
      env.observe(vcu_in, vcu_out);
      if (through_issue) begin
        if (vcu_in.rst_n !== 1'b1) begin
          if (!in_reset) data.refetch_lost(env);
          data.bench.reset();
          data.seq.resync(data.bench.regs, data.bench.mem);
          if (model_on) stand_in.reset();
        end else begin
          data.bench.read_port(issue_out.rf_read_valid, issue_out.rf_read_reg);
          if (model_on)
            stand_in.observe(issue_out, step_ready, rf_read_data, mau_out.opnd_ready, accepted != null, issue_disp,
                             vcu_in, vcu_out);
          data.seq.notices(vcu_out);
        end
      end

      // The VCU's notices name instructions from before this cycle's dispatch
      if (vcu_in.rst_n === 1'b1) begin
        if (vcu_out.ans_event_valid === 1'b1 && sys.through_mau) check_event(menv, follower, vcu_out.ans_event);
        follower.cycle = menv.cycle;
        follower.follow(vcu_out.ret_valid, vcu_out.ret, vcu_out.kill_valid, vcu_out.kill_mask,
                        vcu_out.ans_event_valid, vcu_out.ans_event, vcu_out.irq_accept_valid,
                        vcu_out.irq_accept, vcu_out.rel_valid, vcu_out.rel);
        if (accepted != null && through_issue) begin
          entry = data.bench.dispatched(accepted, vcu_out.disp_tag);
          data.seq.dispatched(accepted, entry.op, vcu_out.disp_tag, entry);
          if (accepted.is_memory()) begin
            op = data.memory_op(accepted, entry.op);
            follower.dispatched_now(op, vcu_out.disp_tag, accepted.stag);
            data.bench.link(entry, op);
          end
        end else if (accepted != null && accepted.is_memory() && sys.through_mau) begin
          op = sys_op(menv, accepted);
          sys.shape_op(menv, op);
          follower.dispatched_now(op, vcu_out.disp_tag, accepted.stag);
          if (accepted.op_class == FU_LOAD) loads.take(accepted, op);
        end
      end else begin
        loads.reset();
      end
      if (menv.trace && mau_in.rst_n === 1'b1 && mau_in.instr_valid === 1'b1 && mau_out.instr_ready === 1'b1)
        foreach (follower.instr_q[i])
          if (follower.instr_q[i].tag == mau_in.instr.tag) begin
            $display("%0d: intake %s", menv.cycle, follower.instr_q[i].name());
            break;
          end
      menv.probe = probe;
      menv.observe(mau_in, mau_out);
      if (through_issue) begin
        if (vcu_in.rst_n === 1'b1 && mau_out.mem_valid === 1'b1 && mau_in.mem_ready === 1'b1
            && menv.mem.access_ops.size() > 0)
          data.bench.mem_transfer(mau_in, mau_out, menv.mem.access_ops[menv.mem.access_ops.size() - 1]);
        data.bench.deliver();
        data.bench.regs.commit();
        data.bench.prune();
        data.system_cycle(env, mau_in, mau_out, issue_out, vcu_in.rst_n);
      end else begin
        loads.observe(menv, mau_in, mau_out, menv.cycle - 1);
      end
      in_reset = vcu_in.rst_n !== 1'b1;
      if (done || env.stop || menv.stop) break;
      @(posedge clk);
      #(HALF_PERIOD / 4);
      if (!through_issue) loads.hold(env.fu[FU_LOAD], menv.cycle);
      env.drive(vcu_in);
      menv.drive(mau_in);
      join_ports();
      if (through_issue) begin
        current_op = env.scalar.current != null ? data.prog.find(env.scalar.current) : null;
        disp_shape = current_op != null ? current_op.issue_shape(env.scalar.current) : '0;
        foreach (data.units[u]) step_ready[u] = data.units[u].step_ready;
        rf_read_data = data.bench.read_port_data();
        if (model_on) stand_in.drive(model_out);
      end
      #(HALF_PERIOD / 8);
      if (sys.through_mau) begin
        vcu_in.xlate_valid = mau_out.xlate_valid;
        vcu_in.xlate = mau_out.xlate;
      end
      #(HALF_PERIOD / 8);
      mau_in.mem_ready = menv.mem_ready(mau_in, mau_out);
      if (through_issue && mau_in.mem_ready)
        mau_in.mem_ready = data.bench.store_ready(follower, mau_out, menv.cycle);
    end
    $display("system: %s, %0d traps and trims matched with the page map", loads.counts(), events_checked);
    sys.report(env, menv, loads);
    vcu_clean = env.finish();
    mau_clean = menv.finish();
    if (vcu_clean && mau_clean) $display("system: both scoreboards clean");
    $finish;
  end
endmodule
