// Memory address unit environment

class mau_env;
  mau_knobs knobs;
  mau_page_map map;
  mau_ref_model model;
  mau_scoreboard sb;
  mau_tlb_model tlb;
  mau_mem_model mem;
  mau_vcu_model vcu;
  mau_test test;
  mau_coverage coverage;
  mau_probe_t probe;

  int cycle;
  event cycle_done;
  int reset_left;
  bit reset_done;
  bit in_reset;
  bit stop;
  int last_progress;
  int quiet_needed = 30;
  int quiet;
  logic [MAU_ERR_W-1:0] expected_errors = '0;
  logic [MAU_ERR_W-1:0] seen_errors = '0;
  bit trace;
  int finish_clean;

  // The follower takes its VCU side from a real VCU
  function new(mau_test test, bit follower = 1'b0);
    this.test = test;
    knobs = new();
    if (!knobs.randomize()) $fatal(1, "knob randomization failed");
    map = new();
    model = new(map);
    sb = new(map);
    tlb = new(map, sb);
    mem = new(sb);
    if (follower) begin
      mau_vcu_follower follow = new(knobs, sb, model, tlb);
      vcu = follow;
    end else begin
      vcu = new(knobs, sb, model, tlb);
    end
    sb.vcu = vcu;

    // Build the cover points without moving the random state, so every test keeps its stimulus
    begin
      string state = process::self().get_randstate();
      coverage = new();
      process::self().set_randstate(state);
    end
    trace = $test$plusargs("TRACE");
    apply_knobs();
    test.configure(this);
    sb.max_errors = knobs.max_errors;
    reset_left = knobs.reset_cycles;
    $display("test %s, knobs: %s", test.name, knobs.describe());
  endfunction

  function void apply_knobs();
    tlb.ready_pct = knobs.tlb_ready_pct;
    tlb.hit_pct = knobs.tlb_hit_pct;
    tlb.miss_max = knobs.tlb_miss_max;
    mem.ready_pct = knobs.mem_ready_pct;
    map.fault_pct = knobs.fault_pct;
    map.access_pct = 40;
    map.store_only_pct = 20;
  endfunction

  // Fast ports for the figures: TLB hits, a ready port, no gaps
  function void fast_ports();
    knobs.instr_gap_pct = 0;
    knobs.opnd_gap_pct = 0;
    knobs.dispatch_gap_pct = 0;
    knobs.tlb_ready_pct = 100;
    knobs.tlb_hit_pct = 100;
    knobs.mem_ready_pct = 100;
    knobs.release_pct = 100;
    knobs.fault_pct = 0;
    apply_knobs();
  endfunction

  function void assert_reset(int cycles);
    reset_left = cycles;
  endfunction

  function int owed_accesses();
    int left = 0;
    foreach (vcu.intake_order[i]) left += vcu.intake_order[i].accesses_owed(cycle);
    return left;
  endfunction

  function bit busy();
    if (reset_left > 0) return 1'b1;
    if (knobs.random_traffic && vcu.generated < knobs.num_ops) return 1'b1;
    return !vcu.idle() || !tlb.idle() || !mem.idle() || owed_accesses() > 0;
  endfunction

  function bit idle();
    return !busy() && quiet >= quiet_needed;
  endfunction

  task wait_cycles(int n);
    repeat (n) @(cycle_done);
  endtask

  task wait_idle();
    while (!idle()) @(cycle_done);
  endtask

  task wait_reset_done();
    while (!reset_done) @(cycle_done);
  endtask

  task wait_intake(mau_op op);
    while (!op.accepted && !op.killed && !op.abandoned) @(cycle_done);
  endtask

  task wait_retired(mau_op op);
    while (!op.retired && !op.killed && !op.abandoned) @(cycle_done);
  endtask

  // Queue an instruction, or an arithmetic entry with no operation
  function mau_op send(mau_op op);
    vcu.add(op);
    return op;
  endfunction

  function mau_op arith();
    mau_op op = new();
    op.phantom = 1'b1;
    vcu.add(op);
    return op;
  endfunction

  // Random instruction within the VCU's limits
  function mau_op random_op();
    mau_op op = new();
    int total = knobs.weight_unit + knobs.weight_strided + knobs.weight_indexed + knobs.weight_fof
        + knobs.weight_whole + knobs.weight_mask;
    int pick = urange(0, total - 1);
    int max_evl;
    if ((pick -= knobs.weight_unit) < 0) op.mode = MEM_UNIT;
    else if ((pick -= knobs.weight_strided) < 0) op.mode = MEM_STRIDED;
    else if ((pick -= knobs.weight_indexed) < 0) op.mode = MEM_INDEXED;
    else if ((pick -= knobs.weight_fof) < 0) op.mode = MEM_FOF;
    else if ((pick -= knobs.weight_whole) < 0) op.mode = MEM_WHOLE;
    else op.mode = MEM_MASK;
    op.store = op.mode != MEM_FOF && chance(knobs.store_pct);
    op.eew = eew_e'(urange(0, 3));
    op.idx_eew = eew_e'(urange(0, 3));
    case (op.mode)
      MEM_WHOLE: op.evl = (1 << urange(0, 3)) * 32 / op.eb();
      MEM_MASK: begin
        op.eew = EEW_8;
        op.evl = (urange(0, 256) + 7) / 8;
      end
      default: begin
        if (chance(knobs.segment_pct)) op.nf = urange(2, 8);
        max_evl = min2(256, (8 / op.nf) * 32 / op.eb());
        if (op.mode == MEM_INDEXED) max_evl = min2(max_evl, 256 / eew_bytes(op.idx_eew));
        op.evl = chance(knobs.short_pct) ? urange(0, min2(max_evl, 12)) : urange(1, max_evl);
        op.masked = chance(knobs.masked_pct);
      end
    endcase
    if (chance(knobs.vstart_pct)) op.vstart = urange(0, min2(255, op.evl + 2));
    fill_addresses(op);
    if (chance(knobs.phantom_pct)) void'(arith());
    return op;
  endfunction

  // Mask, base, stride and indices for an instruction of a given shape
  function void fill_addresses(mau_op op);
    int page;
    if (op.masked) begin
      int density = urange(10, 95);
      for (int i = 0; i < VLEN; i++) op.mask[i] = chance(density);
    end

    // Addresses in a small window of pages, so pages repeat and faults recur
    page = urange(0, knobs.pages - 1);
    op.stride = rand64();
    op.base = 64'h4000_0000 + VA_W'(page) * 4096 + VA_W'(urange(0, 4095) & ~(op.eb() - 1));
    if (chance(knobs.misalign_pct) && op.eb() > 1) op.base[0] = 1'b1;
    if (op.mode == MEM_STRIDED) begin
      case (urange(0, 5))
        0: op.stride = VA_W'(op.nf * op.eb());
        1: op.stride = '0;
        2: op.stride = -VA_W'(op.nf * op.eb() * urange(1, 4));
        3: op.stride = VA_W'(op.eb() * urange(1, 600));
        4: op.stride = -VA_W'(op.eb() * urange(1, 600));
        default: op.stride = VA_W'(4096 + op.eb() * urange(-8, 8));
      endcase
      if (chance(knobs.misalign_pct) && op.eb() > 1) op.stride[0] = 1'b1;
    end
    if (op.mode == MEM_INDEXED) begin
      int span = min2(3 * 4096, (1 << (8 * eew_bytes(op.idx_eew))) - op.nf * op.eb());
      for (int i = 0; i < op.evl; i++) begin
        op.index[i] = VA_W'(urange(0, span) & ~(op.eb() - 1));
        if (chance(knobs.misalign_pct) && op.eb() > 1) op.index[i][0] = 1'b1;
      end
    end
  endfunction

  // Drive this cycle's inputs
  function void drive(ref mau_in_t in);
    in = random_mau_in_t();
    in.test_en = 1'b0;
    vcu.cycle = cycle;
    tlb.cycle = cycle;
    mem.cycle = cycle;
    sb.cycle = cycle;
    mem.drive();
    if (reset_left > 0) begin
      in.rst_n = 1'b0;
      reset_left--;
    end else begin
      in.rst_n = 1'b1;

      // Random stream keeps a few instructions queued
      while (knobs.random_traffic && vcu.generated < knobs.num_ops && vcu.pending.size() < 4) begin
        void'(send(random_op()));
        vcu.generated++;
      end
      vcu.drive(in);
      tlb.drive(in);
      test.drive(this, in);
    end
  endfunction

  function logic mem_ready(mau_in_t in, mau_out_t out);
    if (in.rst_n !== 1'b1) return 1'($urandom());
    return mem.ready(out);
  endfunction

  // Check the cycle and let every model see it
  function void observe(mau_in_t in, mau_out_t out);
    bit activity = 1'b0;
    if (trace) print(in, out);
    coverage.sample(this, in, out, probe);
    if (probe.finish_clean === 1'b1) finish_clean++;
    if (in.rst_n !== 1'b1) begin
      if (reset_done && !in_reset) begin
        sb.resets++;
        $display("cycle %0d: reset with %0d instructions in flight", cycle, vcu.entries.size());
      end
      if (out.instr_ready !== 1'b0 || out.opnd_ready !== 1'b0 || out.tlb_req_valid !== 1'b0
          || out.xlate_valid !== '0 || out.mem_valid !== 1'b0)
        sb.fail("a ready or valid output is high in a reset cycle");
      vcu.reset();
      tlb.reset();
      mem.reset();
      in_reset = 1'b1;
      seen_errors = '0;
      last_progress = cycle;
    end else begin
      reset_done = 1'b1;
      in_reset = 1'b0;

      // Outputs must be known out of reset
      if ($isunknown({out.instr_ready, out.opnd_ready, out.tlb_req_valid, out.xlate_valid, out.mem_valid,
                      out.err_status}))
        sb.fail($sformatf({"a valid, ready or error output is unknown: instr_ready %b opnd_ready %b ",
                           "tlb %b xlate %b mem %b err %b"}, out.instr_ready, out.opnd_ready,
                          out.tlb_req_valid, out.xlate_valid, out.mem_valid, out.err_status));
      vcu.probe = probe;
      vcu.observe(in, out);
      tlb.observe(in, out);
      for (int p = 0; p < XLATE_PORTS; p++)
        if (out.xlate_valid[p] === 1'b1) begin
          sb.report(out.xlate[p]);
          activity = 1'b1;
        end
      mem.observe(in, out);
      if (out.mem_valid === 1'b1 || (in.instr_valid && out.instr_ready) || out.tlb_req_valid === 1'b1
          || in.ret_valid) activity = 1'b1;
      if (activity) last_progress = cycle;

      // Error bits only where the test provokes them
      if (out.err_status !== seen_errors) begin
        if ((out.err_status & ~expected_errors) != '0)
          sb.fail($sformatf("error status %b, none expected beyond %b", out.err_status, expected_errors));
        seen_errors = out.err_status;
      end
      vcu.plan();
      vcu.prune();
    end
    test.observe(this, in, out);
    quiet = (busy() || activity) ? 0 : quiet + 1;

    // Progress and watchdog
    if (knobs.progress_every > 0 && cycle % knobs.progress_every == 0 && cycle > 0)
      $display("cycle %0d: %0d in the VCU, %s, errors %0d", cycle, vcu.entries.size(), sb.counts(), sb.errors);
    if (cycle >= knobs.max_cycles) watchdog($sformatf("cycle limit %0d reached", knobs.max_cycles));
    if (busy() && cycle - last_progress > knobs.stall_cycles) watchdog(stall_note());
    if (sb.stop_requested) stop = 1'b1;
    cycle++;
    ->cycle_done;
  endfunction

  function string stall_note();
    string note = $sformatf("no report, access, request or retirement for %0d cycles", knobs.stall_cycles);
    if (vcu.entries.size() > 0) begin
      mau_op head = vcu.entries[0];
      note = {note, $sformatf(", head %s", head.phantom ? "arithmetic" : head.name())};
      if (!head.phantom)
        note = {note, $sformatf(" frontier %0d fault %0d answered %0d release %0d owes %0d accesses, unreported%s",
                                head.frontier, head.seen_fault, head.answered, head.release_limit,
                                head.accesses_left(cycle), head.unreported(head.fault_elem))};
    end
    note = {note, $sformatf(", %0d instructions and %0d beats waiting, %0d lookups owed", vcu.instr_q.size(),
                            vcu.beat_op.size(), tlb.owed.size())};
    return note;
  endfunction

  function void watchdog(string why);
    $display("summary: %s errors %0d", sb.counts(), sb.errors);
    $fatal(1, "TEST FAILED: watchdog, %s", why);
  endfunction

  // Verdict after the drain
  function bit finish();
    if (!stop) begin
      sb.final_check();
      test.final_check(this);
      if ((seen_errors & expected_errors) != expected_errors)
        sb.fail($sformatf("error status %b, expected %b", seen_errors, expected_errors));
    end
    $display("stats: VCU dispatched %0d, events %0d (traps %0d, trims %0d), flushes %0d, interrupts %0d, kills %0d of %0d instructions, releases %0d, retirements %0d, retire and kill of one tag in a cycle %0d",
             vcu.dispatched, vcu.events, vcu.traps, vcu.trims, vcu.flushes, vcu.interrupts, vcu.kills,
             vcu.killed_ops, vcu.releases, vcu.retirements, vcu.retire_kill_same_cycle);
    $display("stats: TLB requests %0d responses %0d, beats %0d, loads returned %0d dropped %0d, killed tags presented in the broadcast cycle: instructions %0d beats %0d",
             tlb.requests, tlb.responses, vcu.beats, mem.returned, mem.dropped, vcu.killed_instr_presented,
             vcu.killed_beat_presented);
    $display("stats: beats held ahead of their instruction in %0d cycles, killed beats taken with no beat owed %0d",
             vcu.early_held, vcu.killed_beats_dropped);
    $display("stats: kill broadcasts of the oldest owing record %0d, ready checked against its buffer in %0d, beats dropped in them %0d",
             vcu.kill_cycle_checked + vcu.kill_cycle_unchecked, vcu.kill_cycle_checked, vcu.kill_cycle_dropped);
    if (vcu.kill_cycle_unchecked > 0)
      $display("note: ready not checked in %0d of those broadcast cycles, because this bench does not connect the operand unit's inputs",
               vcu.kill_cycle_unchecked);
    $display("figure: latest report for a killed tag %0d cycles after the broadcast (target 2, -1 when none came)",
             sb.kill_report_late);
    return sb.verdict();
  endfunction

  // One line per cycle with every transfer
  function void print(mau_in_t in, mau_out_t out);
    string line = "";
    if (in.rst_n !== 1'b1) line = " reset";
    if (in.instr_valid) line = {line, $sformatf(" instr tag %0d%s", in.instr.tag, out.instr_ready ? "+" : "-")};
    if (in.opnd_valid) line = {line, $sformatf(" beat tag %0d%s", in.opnd.tag, out.opnd_ready ? "+" : "-")};
    if (out.tlb_req_valid)
      line = {line, $sformatf(" req %0d vpn %h%s", out.tlb_req.id, out.tlb_req.vpn, in.tlb_req_ready ? "+" : "-")};
    if (in.tlb_rsp_valid)
      line = {line, $sformatf(" rsp %0d%s", in.tlb_rsp.id, in.tlb_rsp.fault ? (in.tlb_rsp.access ? " access" : " page") : "")};
    for (int p = 0; p < XLATE_PORTS; p++)
      if (out.xlate_valid[p])
        line = {line, $sformatf(" xl %0d%s[%0d:%0d]", out.xlate[p].tag, out.xlate[p].fault ? "!" : "",
                                out.xlate[p].lo, out.xlate[p].hi)};
    if (out.mem_valid)
      line = {line, $sformatf(" mem tag %0d e%0d.%0d %h/%h%s%s", out.mem.tag, out.mem.elem, out.mem.field,
                              out.mem.paddr, out.mem.bytes, out.mem.last ? " last" : "", in.mem_ready ? "+" : "-")};
    if (in.kill_valid) line = {line, $sformatf(" kill %b", in.kill_mask)};
    if (in.ans_event_valid)
      line = {line, $sformatf(" event %s tag %0d at %0d", in.ans_event.kind.name(), in.ans_event.tag,
                              in.ans_event.kind == ANS_TRIM ? int'(in.ans_event.vl) : int'(in.ans_event.vstart))};
    if (in.irq_accept_valid)
      line = {line, $sformatf(" irq tag %0d at %0d", in.irq_accept.tag, in.irq_accept.vstart)};
    if (in.rel_valid) line = {line, $sformatf(" rel %0d<%0d", in.rel.tag, in.rel.limit)};
    if (in.ret_valid) line = {line, $sformatf(" ret %0d %s", in.ret.tag, in.ret.outcome.name())};
    if (line != "") $display("%0d:%s", cycle, line);
  endfunction
endclass
