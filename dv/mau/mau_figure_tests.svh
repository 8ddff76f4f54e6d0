// Timing figure tests

class mau_figure_test extends mau_directed_test;
  virtual function void setup(mau_env env);
    env.fast_ports();
    env.knobs.resolve_delay_max = 0;
    env.knobs.retire_delay_max = 0;
    env.knobs.event_delay_max = 0;
  endfunction

  // Accesses of a group of instructions: count and the cycles from the first to the last
  function void stream_rate(mau_env env, mau_op ops[$], string what, output int count, output int span);
    int first = NEVER;
    int last = -1;
    count = 0;
    foreach (env.mem.access_ops[i])
      if (env.mem.access_ops[i] != null && env.mem.access_ops[i] inside {ops}) begin
        first = min2(first, env.mem.access_cycles[i]);
        last = max2(last, env.mem.access_cycles[i]);
        count++;
      end
    span = last - first + 1;
    $display("figure: %s: %0d accesses in %0d cycles from the first to the last (target one a cycle)", what, count,
             span);
  endfunction
endclass

// Unit-stride, whole-register and mask loads back to back
class mau_fig_streaming_test extends mau_figure_test;
  `mau_register_test(mau_fig_streaming_test, "mau_fig_streaming")

  virtual task run(mau_env env);
    string names[3] = '{"unit-stride streaming", "whole-register streaming", "mask streaming"};
    for (int kind = 0; kind < 3; kind++) begin
      mau_op ops[$];
      int count;
      int span;
      for (int i = 0; i < (kind == 2 ? 64 : 16); i++) begin
        mau_op op;
        case (kind)
          0: op = make(1'b0, MEM_UNIT, EEW_32, 64, page(kind * 8) + VA_W'(i * 256));
          1: op = make(1'b0, MEM_WHOLE, EEW_8, 256, page(kind * 8) + VA_W'(i * 256));
          default: op = make(1'b0, MEM_MASK, EEW_8, 32, page(kind * 8) + VA_W'(i * 32));
        endcase
        ops.push_back(env.send(op));
      end
      foreach (ops[i]) wait_done(env, ops[i]);
      stream_rate(env, ops, names[kind], count, span);
      env.sb.check(count == span, $sformatf("%s: %0d idle cycles between accesses", names[kind], span - count));
    end
  endtask
endclass

// Strided, indexed and segment pieces back to back
class mau_fig_strided_test extends mau_figure_test;
  `mau_register_test(mau_fig_strided_test, "mau_fig_strided")

  virtual task run(mau_env env);
    string names[3] = '{"strided, one element a cycle", "indexed, one element a cycle",
                        "strided segments, one piece a cycle"};
    for (int kind = 0; kind < 3; kind++) begin
      mau_op ops[$];
      int count;
      int span;
      for (int i = 0; i < 8; i++) begin
        mau_op op;
        case (kind)
          0: op = make(1'b0, MEM_STRIDED, EEW_32, 64, page(kind * 16 + i), 1, 64'd64);
          1: begin
            op = make(1'b0, MEM_INDEXED, EEW_32, 64, page(kind * 16 + i));
            op.idx_eew = EEW_32;
            for (int k = 0; k < 64; k++) op.index[k] = VA_W'(urange(0, 1023) * 4);
          end
          default: op = make(1'b0, MEM_STRIDED, EEW_16, 32, page(kind * 16 + i), 3, 64'd6);
        endcase
        ops.push_back(env.send(op));
      end
      foreach (ops[i]) wait_done(env, ops[i]);
      stream_rate(env, ops, names[kind], count, span);
      env.sb.check(count == span, $sformatf("%s: %0d idle cycles between accesses", names[kind], span - count));
    end
  endtask
endclass

// Instruction transfer to its first TLB request, into an idle block
class mau_fig_first_request_test extends mau_figure_test;
  `mau_register_test(mau_fig_first_request_test, "mau_fig_first_request")

  // Masked and indexed instructions, whose beats come in the cycle after the transfer at the earliest
  bit operands;

  virtual task run(mau_env env);
    int worst = -1;
    mem_mode_e modes[6] = '{MEM_UNIT, MEM_STRIDED, MEM_INDEXED, MEM_FOF, MEM_WHOLE, MEM_MASK};
    for (int round = 0; round < 24; round++) begin
      mau_op op;
      mem_mode_e mode = modes[round % 6];
      int requests;
      int latency;
      bit masked = round >= 12 && !(mode inside {MEM_WHOLE, MEM_MASK});
      if ((masked || mode == MEM_INDEXED) != operands) continue;
      op = make(round % 4 == 1 && mode != MEM_FOF, mode, mode == MEM_MASK ? EEW_8 : EEW_32,
                mode == MEM_MASK ? 8 : 16, page(round) + 64, 1, 64'd12);
      op.masked = masked;
      requests = env.tlb.requests;
      void'(env.send(op));
      env.wait_intake(op);
      while (env.tlb.requests == requests && env.cycle < op.intake_cycle + 50) env.wait_cycles(1);
      latency = env.tlb.last_request_cycle - op.intake_cycle;
      $display("cycle %0d: %s transferred in cycle %0d, first TLB request %0d cycles later", env.cycle, op.name(),
               op.intake_cycle, latency);
      worst = max2(worst, latency);
      wait_done(env, op);
      env.wait_cycles(10);
    end
    $display("figure: instruction transfer to its first TLB request%s: at most %0d cycles (target 3)",
             operands ? ", masked or indexed" : "", worst);
    env.sb.check(worst <= 3, $sformatf("first TLB request %0d cycles after the transfer", worst));
  endtask
endclass

class mau_fig_first_request_operands_test extends mau_fig_first_request_test;
  `mau_register_test(mau_fig_first_request_operands_test, "mau_fig_first_request_operands")

  virtual function void setup(mau_env env);
    super.setup(env);
    operands = 1'b1;
  endfunction
endclass

// Pieces on a page already answered, walked one a cycle after the first request
class mau_fig_known_page_test extends mau_figure_test;
  `mau_register_test(mau_fig_known_page_test, "mau_fig_known_page")

  virtual task run(mau_env env);
    int worst = -1;
    for (int round = 0; round < 8; round++) begin
      mau_op op = make(round % 2, MEM_STRIDED, round < 4 ? EEW_64 : EEW_16, 32, page(round * 2), 1,
                       round < 4 ? 64'd8 : 64'd32);
      int requests = env.tlb.requests;
      int first_request;
      void'(env.send(op));
      env.wait_intake(op);
      while (env.tlb.requests == requests) env.wait_cycles(1);
      first_request = env.tlb.last_request_cycle;
      wait_done(env, op);

      // The walk takes piece k no later than k cycles after the one that sent the request
      for (int k = 4; k < op.evl; k++) begin
        int late = op.report_cycle[k] - (first_request - 1 + k);
        worst = max2(worst, late);
      end
      env.wait_cycles(10);
    end
    $display("figure: piece on an answered page to its report: at most %0d cycles after the latest cycle in which a walk of one piece a cycle takes it (target 2)",
             worst);
    env.sb.check(worst <= 2, $sformatf("a piece on an answered page was reported %0d cycles after its walk", worst));
  endtask
endclass

// Kills with reports in flight, the cutoff measured
class mau_fig_kill_cutoff_test extends mau_random_kills_test;
  `mau_register_test(mau_fig_kill_cutoff_test, "mau_fig_kill_cutoff")

  virtual function void configure_more(mau_env env);
    super.configure_more(env);
    env.knobs.flush_pm = 60;
    env.knobs.tlb_hit_pct = 30;
    env.knobs.num_ops = 250;
  endfunction

  virtual function void final_check(mau_env env);
    $display("figure: kill broadcast to the last report of a killed record: %0d reports in drain windows, the latest %0d cycles after the broadcast (target 2, -1 when none came)",
             env.sb.window_reports, env.sb.kill_report_late);
  endfunction
endclass

// Loads under the finish bound's conditions, alone and back to back
class mau_fig_finish_test extends mau_figure_test;
  `mau_register_test(mau_fig_finish_test, "mau_fig_finish")

  virtual function void setup(mau_env env);
    super.setup(env);
    env.knobs.store_pct = 0;
    env.knobs.masked_pct = 0;
    env.knobs.misalign_pct = 0;
    env.knobs.weight_indexed = 0;
    env.knobs.weight_unit = 4;
    env.knobs.weight_strided = 4;
    env.knobs.weight_fof = 1;
    env.knobs.weight_whole = 1;
    env.knobs.weight_mask = 1;
    env.knobs.segment_pct = 40;
    env.knobs.short_pct = 60;
    env.knobs.vstart_pct = 20;
    env.apply_knobs();
  endfunction

  virtual task run(mau_env env);
    // Segments and elements each on a page of their own, the slowest shapes for the lookup slots
    for (int round = 0; round < 12; round++) begin
      mau_op ops[$];
      int nf = round % 4 + 5;
      eew_e eew = round < 8 ? EEW_64 : EEW_32;
      logic [VA_W-1:0] base = 64'h4000_0000 + VA_W'(round * 40) * 4096 + VA_W'(4096 - (round % 3) * 8 - 8);
      for (int i = 0; i <= round % 2; i++) begin
        mau_op op = make(1'b0, MEM_STRIDED, eew, eew == EEW_64 ? 4 : 8, base + VA_W'(i * 20) * 4096, i == 0 ? nf : 1,
                         64'd4096 + VA_W'((round % 3) * 8));
        op.vstart = round % 3 == 2 ? 1 : 0;
        ops.push_back(send(env, op));
      end
      foreach (ops[i]) wait_done(env, ops[i]);
    end

    // Random shapes in bursts of one to three
    for (int round = 0; round < 150; round++) begin
      mau_op ops[$];
      int burst = urange(1, 3);
      for (int i = 0; i < burst; i++) ops.push_back(env.send(env.random_op()));
      foreach (ops[i]) wait_done(env, ops[i]);
      if (round % 50 == 49) $display("cycle %0d: %0d rounds sent", env.cycle, round + 1);
    end
    $display("figure: %0d instructions finished under the finish bound's conditions", env.finish_clean);
    env.sb.check(env.finish_clean > 0, "no instruction finished under the finish bound's conditions");
  endtask
endclass
