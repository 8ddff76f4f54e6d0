// Clock-enable tests

// Wake hints, pin history and idle tracking for the power tests
class avc_power_base extends avc_test;
  localparam int CHANNELS = NUM_FUS + NUM_LANES;
  localparam int IDLE_CYCLES = 32;

  // One hint at a chosen cycle, or random ones ahead of the stream
  int hint_cycle = -1;
  op_class_e hint_class;
  logic [NUM_LANES-1:0] hint_lanes;
  int auto_hint_pct;
  int stray_hint_pct;
  int hints_sent;

  // Pins of this cycle and the one before
  logic [CHANNELS-1:0] req_now;
  logic [CHANNELS-1:0] ack_now;
  logic [CHANNELS-1:0] req_before;
  logic [CHANNELS-1:0] ack_before;
  logic [CHANNELS-1:0] run_now;
  bit reset_before;

  // Last cycle with an entry, a presented dispatch, a hint or a reset, and with any clock level high
  int last_busy = -1;
  int last_clock = -1;

  // Instruction watched by a directed case
  avc_instr watched;
  int presented_cycle;
  int first_rise[CHANNELS];

  string figures[$];

  // The power tests send their own hints, so the scalar core sends none
  function void quiet_knobs(avc_env env);
    env.knobs.wake_lead = -1;
    env.knobs.random_traffic = 1'b0;
    env.knobs.disp_gap_pct = 0;
    env.knobs.resolve_pct = 100;
    env.knobs.resolve_delay_max = 0;
    env.knobs.query_pct = 0;
    env.knobs.fu_wait_max = 0;
    env.knobs.fu_cpl_delay_max = 2;
    env.knobs.fu_withdraw_pct = 0;
    env.knobs.fu_hold_max = 1000000;
    env.knobs.fu_oldest_pct = 100;
    env.knobs.lsu_port_pct = 100;
    env.knobs.lsu_fast = 1'b0;
    env.knobs.lsu_delay_max = 6;
    env.knobs.lsu_split_pct = 30;
    env.knobs.chain_pct = 0;
    env.knobs.max_cycles = 200000;
  endfunction

  static function logic [CHANNELS-1:0] clocks_of(avc_instr instr);
    return avc_power_model::clocks_of(instr.payload());
  endfunction

  static function string clocks_text(logic [CHANNELS-1:0] clocks);
    return $sformatf("lanes %b FUs %b", clocks[CHANNELS-1:NUM_FUS], clocks[NUM_FUS-1:0]);
  endfunction

  function void hint_at(int cycle, op_class_e op_class, logic [NUM_LANES-1:0] lanes);
    hint_cycle = cycle;
    hint_class = op_class;
    hint_lanes = lanes;
  endfunction

  function void hint_for(int cycle, avc_instr instr);
    hint_at(cycle, instr.op_class, avc_power_model::lanes_of(instr.payload()));
  endfunction

  function void put_hint(ref avc_in_t in, input op_class_e op_class, input logic [NUM_LANES-1:0] lanes);
    in.wake_valid = 1'b1;
    in.wake.op_class = op_class;
    in.wake.lanes = lanes;
    hints_sent++;
  endfunction

  virtual function void drive(avc_env env, ref avc_in_t in);
    if (env.cycle == hint_cycle) begin
      put_hint(in, hint_class, hint_lanes);
    end else if (auto_hint_pct > 0 && env.scalar.stream.size() > 0 && chance(auto_hint_pct)) begin
      avc_instr next = env.scalar.stream[0];
      put_hint(in, next.op_class, avc_power_model::lanes_of(next.payload()));
    end else if (stray_hint_pct > 0 && chance(stray_hint_pct)) begin
      put_hint(in, op_class_e'(urange(0, NUM_FUS - 1)), NUM_LANES'($urandom()));
    end
  endfunction

  function void watch(avc_instr instr);
    watched = instr;
    presented_cycle = -1;
    foreach (first_rise[ch]) first_rise[ch] = -1;
  endfunction

  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    req_before = req_now;
    ack_before = ack_now;
    req_now = {out.lane_ce_req, out.fu_ce_req};
    ack_now = {in.lane_ce_ack, in.fu_ce_ack};
    run_now = avc_power_model::running(in, out);
    if (env.model.size() > 0 || in.disp_valid === 1'b1 || in.wake_valid === 1'b1 || in.rst_n !== 1'b1)
      last_busy = env.cycle;
    if ((req_now | ack_now) !== '0) last_clock = env.cycle;

    // Presentation and the first request rises of the watched instruction
    if (watched != null && presented_cycle < 0 && in.disp_valid === 1'b1 && in.rst_n === 1'b1 &&
        in.disp.stag == watched.stag)
      presented_cycle = env.cycle;
    if (watched != null)
      for (int ch = 0; ch < CHANNELS; ch++)
        if (first_rise[ch] < 0 && req_before[ch] === 1'b0 && req_now[ch] === 1'b1 && !reset_before &&
            in.rst_n === 1'b1)
          first_rise[ch] = env.cycle;
    reset_before = in.rst_n !== 1'b1;
  endfunction

  // Drain, then wait until no clock level has been high for a while
  task wait_clocks_off(avc_env env, int quiet = 40);
    int limit;
    env.wait_idle();
    limit = env.cycle + 400;
    while ((env.cycle - last_clock < quiet || env.cycle - last_busy < quiet) && env.cycle < limit)
      env.wait_cycles(1);
    if (env.cycle >= limit)
      env.sb.fail($sformatf("clock levels still high 400 cycles after the drain: requests %s, acknowledges %s",
                            clocks_text(req_now), clocks_text(ack_now)));
  endtask

  function void print_figures(avc_env env);
    foreach (figures[i]) $display("figure: %s", figures[i]);
    $display("stats: %s", env.model.power.summary());
  endfunction

  virtual function void final_check(avc_env env);
    print_figures(env);
  endfunction
endclass

// Traffic, then 32 idle cycles: every request low
class avc_power_idle_test extends avc_power_base;
  `avc_register_test(avc_power_idle_test, "power_idle")

  int rounds = 8;
  int idle_samples;
  bit measuring;
  int sample_cycle = -1;

  // Enabled flops after the idle stretch, worst round
  longint worst_enabled = -1;
  longint worst_total;

  virtual function void configure(avc_env env);
    env.knobs.num_instrs = 0;
    env.knobs.max_cycles = 400000;
    env.knobs.wake_lead = -1;
    auto_hint_pct = urange(0, 40);
    stray_hint_pct = urange(0, 2);
  endfunction

  virtual task run(avc_env env);
    for (int round = 0; round < rounds; round++) begin
      int hint_pct = auto_hint_pct;
      int stray_pct = stray_hint_pct;
      if (round > 0 && !env.knobs.randomize()) $fatal(1, "knob randomization failed");
      env.knobs.num_instrs = env.scalar.generated + urange(100, 600);
      $display("cycle %0d: round %0d, %0d instructions, hints %0d%%, stray hints %0d%%, knobs: %s", env.cycle,
               round, env.knobs.num_instrs - env.scalar.generated, hint_pct, stray_pct, env.knobs.describe());
      env.wait_idle();

      // Some rounds end on a hint that no dispatch follows
      auto_hint_pct = 0;
      stray_hint_pct = 0;
      if (round % 3 == 2) begin
        hint_at(env.cycle + 1, op_class_e'(urange(0, NUM_FUS - 1)), NUM_LANES'(urange(1, 15)));
        $display("cycle %0d: stray hint for %s lanes %b", env.cycle + 1, hint_class.name(), hint_lanes);
      end
      env.wait_cycles(2);
      measuring = 1'b1;
      sample_cycle = -1;
      while (sample_cycle < 0) env.wait_cycles(1);
      env.wait_cycles(8);
      measuring = 1'b0;
      auto_hint_pct = hint_pct;
      stray_hint_pct = stray_pct;
    end
  endtask

  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    super.observe(env, in, out);
    if (!measuring || env.cycle - last_busy <= IDLE_CYCLES) return;
    if (req_now !== '0)
      env.sb.fail($sformatf("requests %s after %0d idle cycles", clocks_text(req_now), env.cycle - 1 - last_busy));
    if (sample_cycle < 0) begin
      sample_cycle = env.cycle;
      idle_samples++;
      $display("cycle %0d: %0d idle cycles since cycle %0d, requests %s", env.cycle, env.cycle - 1 - last_busy,
               last_busy, clocks_text(req_now));
      count_flops(env);
    end
  endfunction

  // Flops behind open clock gates plus every ungated flop, read from the design's own counts
  function void count_flops(avc_env env);
    longint enabled = longint'(tb.dut.enabled_flops);
    longint total = longint'(tb.dut.total_flops);
    $display("cycle %0d: idle flops enabled: %0d of %0d (%0.2f%%), target 5%%", env.cycle, enabled, total,
             total > 0 ? 100.0 * enabled / total : 0.0);
    if (total <= 0) begin
      env.sb.fail("the design reports no flops");
      return;
    end
    if (100 * enabled > 5 * total)
      env.sb.fail($sformatf("idle flops enabled: %0d of %0d, above the 5%% target", enabled, total));
    if (worst_enabled < 0 || enabled * worst_total > worst_enabled * total) begin
      worst_enabled = enabled;
      worst_total = total;
    end
  endfunction

  virtual function void final_check(avc_env env);
    env.sb.check(idle_samples == rounds, $sformatf("idle measured after %0d of %0d rounds", idle_samples, rounds));
    figures.push_back($sformatf("every request low after %0d idle cycles in %0d of %0d rounds", IDLE_CYCLES,
                                idle_samples, rounds));
    print_figures(env);
    if (worst_enabled < 0) begin
      env.sb.fail("idle flops never counted");
    end else begin
      $display("idle flops enabled: %0d of %0d (%0.2f%%), target 5%%", worst_enabled, worst_total,
               100.0 * worst_enabled / worst_total);
    end
  endfunction
endclass

// Wake hints ahead of dispatch, against dispatch without a hint
class avc_power_wake_test extends avc_power_base;
  `avc_register_test(avc_power_wake_test, "power_wake")

  int cases;
  int exact_cases;

  virtual function void configure(avc_env env);
    quiet_knobs(env);
    env.knobs.ce_delay_max = 0;
  endfunction

  // Up to 64 elements, within the eight groups an entry tracks
  function avc_instr pick(op_class_e op_class);
    eew_e eew = eew_e'(urange(0, 3));
    int vl = urange(1, min2(64, MAX_GROUPS * elems_per_group(eew)));
    case (op_class)
      FU_LOAD, FU_STORE: return avc_instr::mem(op_class, MEM_UNIT, eew, vl);
      default: return avc_instr::arith(op_class, eew, vl);
    endcase
  endfunction

  // One dispatch after idle, with a hint lead cycles ahead (none when lead < 0)
  task wake_case(avc_env env, avc_instr instr, int lead, bit exact, logic [NUM_LANES-1:0] hint_mask = '1);
    logic [CHANNELS-1:0] clocks;
    logic [CHANNELS-1:0] hinted;
    int start;
    int present;
    int waited;
    int due;
    string what;
    wait_clocks_off(env);
    clocks = clocks_of(instr);
    hinted = '0;
    start = env.cycle + 1;
    present = lead < 0 ? start : start + lead;
    if (lead >= 0) begin
      hint_at(start, instr.op_class, avc_power_model::lanes_of(instr.payload()) & hint_mask);
      hinted = avc_power_model::channels_of(hint_class, hint_lanes);
    end
    env.scalar.pause_until = present;
    env.scalar.push(instr);
    watch(instr);
    env.wait_dispatched(instr);
    env.wait_cycles(1);
    waited = instr.disp_cycle - presented_cycle;
    what = $sformatf("%s vl %0d needs %s, %s, acknowledge delay %0s", instr.op_class.name(), instr.vl,
                     clocks_text(clocks),
                     lead < 0 ? "no hint" : $sformatf("hint %0d ahead for %s", lead, clocks_text(hinted)),
                     exact ? "0" : $sformatf("up to %0d", env.knobs.ce_delay_max));
    cases++;

    // Presented as planned and accepted
    env.sb.check(presented_cycle == present && instr.disp_cycle >= present,
                 $sformatf("%s: planned at %0d, presented %0d, accepted %0d", what, present, presented_cycle,
                           instr.disp_cycle));

    // Every hinted clock rises in the cycle after the hint, every other one after presentation
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (hinted[ch])
        env.sb.check(first_rise[ch] == start + 1,
                     $sformatf("%s: %s rose in %0d after the hint in %0d", what,
                               avc_power_model::channel_name(ch), first_rise[ch], start));
      else if (clocks[ch])
        env.sb.check(first_rise[ch] == present + 1,
                     $sformatf("%s: %s rose in %0d, dispatch presented in %0d", what,
                               avc_power_model::channel_name(ch), first_rise[ch], present));
    end

    // With an immediate acknowledge: two cycles without a useful hint, none once the hint is two ahead
    if (exact) begin
      exact_cases++;
      if (lead < 0 || lead >= 2 * avc_power_model::CE_HOLD_OFF + 2 || (clocks & ~hinted) != '0) due = 2;
      else due = max2(0, 2 - lead);
      env.sb.check(waited == due, $sformatf("%s: dispatch waited %0d cycles, expected %0d", what, waited, due));
    end else if (lead >= 2 + int'(env.knobs.ce_delay_max) && lead < 2 * avc_power_model::CE_HOLD_OFF &&
                 (clocks & ~hinted) == '0) begin
      env.sb.check(waited == 0, $sformatf("%s: dispatch waited %0d cycles", what, waited));
    end else if (lead < 0) begin
      env.sb.check(waited >= 2, $sformatf("%s: dispatch waited only %0d cycles without a hint", what, waited));
    end
    $display("cycle %0d: %s: presented %0d, accepted %0d, waited %0d", env.cycle, what, presented_cycle,
             instr.disp_cycle, waited);
    if (exact) figures.push_back($sformatf("%s: waited %0d cycles", what, waited));
    watched = null;
  endtask

  virtual task run(avc_env env);
    int leads[$] = '{-1, 1, 2, 3, 5, 8, 16, 24, 30, 40};
    for (int cls = 0; cls < NUM_FUS; cls++)
      foreach (leads[i]) wake_case(env, pick(op_class_e'(cls)), leads[i], 1'b1);

    // A hint that leaves out lanes: the missing lanes wait for the dispatch
    wake_case(env, avc_instr::arith(FU_ALU, EEW_64, 4), 4, 1'b1, 4'b0001);
    wake_case(env, avc_instr::mem(FU_LOAD, MEM_UNIT, EEW_32, 8), 6, 1'b1, 4'b0011);

    // Random acknowledge delays
    env.knobs.ce_delay_max = 6;
    for (int i = 0; i < 40; i++) begin
      int lead = chance(25) ? -1 : urange(1, 45);
      wake_case(env, pick(op_class_e'(urange(0, NUM_FUS - 1))), lead, 1'b0);
    end
  endtask

  virtual function void final_check(avc_env env);
    env.sb.check(cases == 5 * 10 + 2 + 40 && exact_cases == 52, $sformatf("ran %0d cases", cases));
    print_figures(env);
  endfunction
endclass

// Narrowing, gather and indexed instructions at short vl after idle
class avc_power_lanes_test extends avc_power_base;
  `avc_register_test(avc_power_lanes_test, "power_lanes")

  int cases;
  int random_phase;

  virtual function void configure(avc_env env);
    quiet_knobs(env);
    env.knobs.ce_delay_max = urange(0, 4);
  endfunction

  // Expected lanes are written out here from the rule, apart from the model's function
  task lane_case(avc_env env, string name, avc_instr instr, logic [NUM_LANES-1:0] lanes, int lead = -1);
    logic [CHANNELS-1:0] clocks;
    string what;
    wait_clocks_off(env);
    what = $sformatf("%s, %s EEW %0d, source EEW %0d, index EEW %0d, vl %0d, %s", name, instr.op_class.name(),
                     8 << int'(instr.eew), 8 << int'(instr.src_eew), 8 << int'(instr.idx_eew), instr.vl,
                     instr.group_mode.name());
    clocks = avc_power_model::channels_of(instr.op_class, lanes);
    env.sb.check(avc_power_model::lanes_of(instr.payload()) == lanes,
                 $sformatf("%s: model lanes %b, rule gives %b", what, avc_power_model::lanes_of(instr.payload()),
                           lanes));
    if (lead >= 0) hint_for(env.cycle + 1, instr);
    env.scalar.pause_until = env.cycle + 1 + max2(lead, 0);
    env.scalar.push(instr);
    watch(instr);
    while (!instr.dispatched) begin
      env.wait_cycles(1);

      // Check the pins of the acceptance cycle itself
      if (instr.dispatched) begin
        env.sb.check((clocks & ~run_now) == '0,
                     $sformatf("%s: accepted with %s running, needs %s", what, clocks_text(run_now),
                               clocks_text(clocks)));
        env.sb.check((req_now & ~clocks) == '0,
                     $sformatf("%s: requests %s at acceptance, needs only %s", what, clocks_text(req_now),
                               clocks_text(clocks)));
      end
    end
    cases++;
    $display("cycle %0d: %s: lanes %b running at acceptance, waited %0d cycles", env.cycle, what, lanes,
             instr.disp_cycle - presented_cycle);
    figures.push_back($sformatf("%s: lanes %b", what, lanes));
    watched = null;
  endtask

  function avc_instr narrowing(op_class_e op_class, eew_e eew, int vl);
    avc_instr instr = avc_instr::arith(op_class, eew, vl);
    instr.src_eew = eew_e'(int'(eew) + 1);
    return instr;
  endfunction

  function avc_instr indexed(op_class_e op_class, eew_e eew, eew_e index, int vl);
    avc_instr instr = avc_instr::mem(op_class, MEM_INDEXED, eew, vl);
    instr.idx_eew = index;
    return instr;
  endfunction

  virtual task run(avc_env env);
    avc_instr instr;

    // Narrowing: the double-width source sets the lanes
    lane_case(env, "narrowing", narrowing(FU_ALU, EEW_8, 3), 4'b0001);
    lane_case(env, "narrowing", narrowing(FU_ALU, EEW_8, 5), 4'b0011);
    lane_case(env, "narrowing", narrowing(FU_ALU, EEW_8, 9), 4'b0111);
    lane_case(env, "narrowing", narrowing(FU_ALU, EEW_8, 17), 4'b1111);
    lane_case(env, "narrowing", narrowing(FU_MAC, EEW_16, 3), 4'b0011);
    lane_case(env, "narrowing", narrowing(FU_MAC, EEW_32, 5), 4'b1111);
    lane_case(env, "narrowing with a hint", narrowing(FU_ALU, EEW_16, 5), 4'b0111, 3);

    // Gather and other permutes use every lane, whatever vl is
    lane_case(env, "gather", avc_instr::arith(FU_PERM, EEW_8, 2), 4'b1111);
    instr = avc_instr::arith(FU_PERM, EEW_8, 3);
    instr.src_eew = EEW_16;
    lane_case(env, "gather with 16-bit indices", instr, 4'b1111);
    lane_case(env, "permute at vl 0", avc_instr::arith(FU_PERM, EEW_32, 0), 4'b1111);

    // Indexed: the index width sets the lanes when it is the widest
    lane_case(env, "indexed load", indexed(FU_LOAD, EEW_8, EEW_64, 3), 4'b0111);
    lane_case(env, "indexed load", indexed(FU_LOAD, EEW_8, EEW_32, 1), 4'b0001);
    lane_case(env, "indexed load", indexed(FU_LOAD, EEW_16, EEW_64, 4), 4'b1111);
    lane_case(env, "indexed load", indexed(FU_LOAD, EEW_64, EEW_8, 3), 4'b0111);
    lane_case(env, "indexed store", indexed(FU_STORE, EEW_16, EEW_32, 5), 4'b0111);
    lane_case(env, "indexed store", indexed(FU_STORE, EEW_8, EEW_64, 2), 4'b0011);
    lane_case(env, "indexed load with a hint", indexed(FU_LOAD, EEW_8, EEW_64, 6), 4'b1111, 4);

    // Scalar results read lane 0, and an empty body needs no lane
    lane_case(env, "scalar move at vl 0", avc_instr::arith(FU_ALU, EEW_32, 0, 0, GRP_SCALAR), 4'b0001);
    lane_case(env, "scalar move at vl 9", avc_instr::arith(FU_ALU, EEW_64, 9, 0, GRP_SCALAR), 4'b1111);
    lane_case(env, "arithmetic at vl 0", avc_instr::arith(FU_MAC, EEW_32, 0), 4'b0000);
    lane_case(env, "store at vl 1", avc_instr::mem(FU_STORE, MEM_UNIT, EEW_64, 1), 4'b0001);

    // Short random traffic with idle gaps, so that most dispatches find their lanes off
    random_phase = 1;
    env.knobs.random_traffic = 1'b1;
    env.knobs.short_vl_pct = 90;
    env.knobs.frac_lmul_pct = 60;
    env.knobs.ce_delay_max = 4;
    env.knobs.weight_load = 4;
    env.knobs.weight_store = 2;
    env.knobs.weight_mac = 3;
    env.knobs.weight_alu = 4;
    env.knobs.weight_perm = 2;
    for (int burst = 0; burst < 30; burst++) begin
      env.knobs.num_instrs = env.scalar.generated + urange(1, 6);
      env.wait_idle();
      env.scalar.pause_until = env.cycle + urange(20, 50);
      env.wait_cycles(1);
      while (env.cycle < env.scalar.pause_until) env.wait_cycles(1);
    end
  endtask

  virtual function void final_check(avc_env env);
    env.sb.check(cases == 21, $sformatf("ran %0d of 21 directed cases", cases));
    figures.push_back($sformatf("dispatch cycles spent waiting for clocks: %0d", env.model.power.clock_waits));
    print_figures(env);
  endfunction
endclass

// Reset in each phase of a handshake, and a dispatch in the first cycle after it
class avc_power_reset_test extends avc_power_base;
  `avc_register_test(avc_power_reset_test, "power_reset")

  localparam int PHASE_IDLE = 0;
  localparam int PHASE_RISING = 1;
  localparam int PHASE_RUNNING = 2;
  localparam int PHASE_FALLING = 3;

  // Reset armed on a request edge of one channel, some cycles after it
  int arm_channel = -1;
  bit arm_rise;
  int arm_delay;
  int arm_cycles;
  int arm_ack_delay = -1;
  int edge_cycle = -1;

  // Phase of every channel in the cycle before each reset
  int phase_count[4];
  int resets_seen;
  int resets_ended;
  int first_after = -1;
  int first_cycle_dispatches;
  int first_cycle_refused;

  virtual function void configure(avc_env env);
    quiet_knobs(env);
    env.knobs.ce_delay_max = 3;
    env.knobs.dispatch_after_reset = 1'b1;
  endfunction

  function void arm(int channel, bit rise, int delay, int cycles, int ack_delay = -1);
    arm_channel = channel;
    arm_rise = rise;
    arm_delay = delay;
    arm_cycles = cycles;
    arm_ack_delay = ack_delay;
    edge_cycle = -1;
  endfunction

  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    bit was_reset = reset_before;
    super.observe(env, in, out);

    // Phase of each channel when a reset begins
    if (in.rst_n !== 1'b1 && !was_reset && env.cycle > 0) begin
      resets_seen++;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        int phase = PHASE_IDLE;
        if (req_before[ch] === 1'b1) phase = ack_before[ch] === 1'b1 ? PHASE_RUNNING : PHASE_RISING;
        else if (ack_before[ch] === 1'b1) phase = PHASE_FALLING;
        phase_count[phase]++;
      end
    end

    // A dispatch in the first cycle after reset finds every clock stopped
    if (in.rst_n === 1'b1 && was_reset) begin
      resets_ended++;
      first_after = env.cycle;
      if (in.disp_valid === 1'b1) begin
        first_cycle_dispatches++;
        if (out.disp_ready !== 1'b1) first_cycle_refused++;
      end
    end

    // Reset on the armed edge, or some cycles after it
    if (arm_channel >= 0 && in.rst_n === 1'b1 && req_before[arm_channel] === !arm_rise &&
        req_now[arm_channel] === arm_rise) begin
      edge_cycle = env.cycle;
      if (arm_ack_delay >= 0) env.ce.next_delay[arm_channel] = arm_ack_delay;
      if (arm_delay == 0) env.assert_reset(arm_cycles);
      $display("cycle %0d: %s %s, reset %0d cycles later", env.cycle, avc_power_model::channel_name(arm_channel),
               arm_rise ? "rose" : "fell", arm_delay + 1);
      arm_channel = -1;
    end else if (edge_cycle >= 0 && arm_delay > 0 && env.cycle == edge_cycle + arm_delay) begin
      env.assert_reset(arm_cycles);
    end
  endfunction

  task wait_reset_over(avc_env env, int ended);
    while (resets_ended == ended) env.wait_cycles(1);
  endtask

  // The dispatch waits across the reset and is presented again in its first cycle
  task check_after(avc_env env, avc_instr instr, string what);
    int after = first_after;
    env.wait_dispatched(instr);
    env.wait_cycles(1);
    env.sb.check(instr.dispatched && instr.disp_cycle > after,
                 $sformatf("%s: dispatched %0b in cycle %0d, first cycle after reset %0d", what, instr.dispatched,
                           instr.disp_cycle, after));
    figures.push_back($sformatf("%s: dispatch presented in the first cycle after reset, accepted %0d cycles later",
                                what, instr.disp_cycle - after));
    $display("cycle %0d: %s: first cycle after reset %0d, accepted in %0d", env.cycle, what, after,
             instr.disp_cycle);
  endtask

  virtual task run(avc_env env);
    avc_instr instr;
    avc_instr held;
    int alu = int'(FU_ALU);
    int lane = NUM_FUS + 2;
    int ended;

    // Rising phase: request high, acknowledge late, reset two cycles after the rise
    wait_clocks_off(env);
    $display("cycle %0d: reset with the ALU request high and its acknowledge low", env.cycle);
    ended = resets_ended;
    env.ce.next_delay[alu] = 12;
    arm(alu, 1'b1, 2, 2);
    instr = avc_instr::arith(FU_ALU, EEW_32, 8);
    env.scalar.push(instr);
    wait_reset_over(env, ended);
    check_after(env, instr, "reset in the rising phase");

    // The acknowledge rises in the reset cycle itself and falls late after it
    wait_clocks_off(env);
    $display("cycle %0d: reset in the cycle the lane 2 acknowledge rises", env.cycle);
    ended = resets_ended;
    env.ce.next_delay[lane] = 0;
    arm(lane, 1'b1, 0, 3, 7);
    instr = avc_instr::arith(FU_MAC, EEW_64, 12);
    env.scalar.push(instr);
    wait_reset_over(env, ended);
    check_after(env, instr, "acknowledge rising in the reset cycle");

    // Falling phase: request low, acknowledge still high at reset
    wait_clocks_off(env);
    $display("cycle %0d: reset with the ALU request low and its acknowledge high", env.cycle);
    ended = resets_ended;
    instr = avc_instr::arith(FU_ALU, EEW_32, 8);
    env.scalar.push(instr);
    env.wait_dispatched(instr);
    env.ce.next_delay[alu] = 10;
    arm(alu, 1'b0, 2, 1);
    instr = avc_instr::arith(FU_ALU, EEW_16, 8);
    env.scalar.pause_until = NEVER;
    env.scalar.push(instr);
    wait_reset_over(env, ended);
    env.scalar.pause_until = 0;
    check_after(env, instr, "reset in the falling phase");

    // Complete handshakes: an entry in flight keeps the FU and every lane running
    wait_clocks_off(env);
    $display("cycle %0d: reset with the ALU and every lane running", env.cycle);
    ended = resets_ended;
    held = avc_instr::arith(FU_ALU, EEW_64, 4);
    held.hold_requests = 1'b1;
    env.scalar.push(held);
    env.wait_dispatched(held);
    env.wait_cycles(10);
    for (int ch = 0; ch < CHANNELS; ch++) env.ce.next_delay[ch] = urange(2, 9);
    instr = avc_instr::arith(FU_ALU, EEW_64, 4);
    env.scalar.pause_until = NEVER;
    env.scalar.push(instr);
    env.assert_reset(2);
    wait_reset_over(env, ended);
    env.scalar.pause_until = 0;
    check_after(env, instr, "reset with every clock of the entry running");
    for (int ch = 0; ch < CHANNELS; ch++) env.ce.next_delay[ch] = -1;

    // Random traffic with slow acknowledges, hints and resets at random points
    $display("cycle %0d: random traffic with resets", env.cycle);
    env.knobs.random_traffic = 1'b1;
    env.knobs.num_instrs = env.scalar.generated + 3000;
    env.knobs.disp_gap_pct = 30;
    env.knobs.disp_gap_max = 6;
    env.knobs.ce_delay_max = 6;
    env.ce.long_pct = 10;
    env.ce.long_max = 30;
    auto_hint_pct = 20;
    stray_hint_pct = 1;
    for (int i = 0; i < 30 && env.scalar.generated < env.knobs.num_instrs; i++) begin
      env.wait_cycles(urange(5, 200));
      if (chance(50)) env.scalar.pause_until = env.cycle + urange(10, 40);
      env.wait_cycles(urange(0, 40));
      ended = resets_ended;
      env.assert_reset(urange(1, 3));
      wait_reset_over(env, ended);
    end
    env.wait_idle();
    env.ce.long_pct = 0;
    auto_hint_pct = 0;
    stray_hint_pct = 0;
  endtask

  virtual function void final_check(avc_env env);
    figures.push_back($sformatf("%0d resets, channel phases at reset: idle %0d, rising %0d, running %0d, falling %0d",
                                resets_seen, phase_count[PHASE_IDLE], phase_count[PHASE_RISING],
                                phase_count[PHASE_RUNNING], phase_count[PHASE_FALLING]));
    figures.push_back($sformatf("dispatches in the first cycle after reset: %0d, refused for clocks %0d",
                                first_cycle_dispatches, first_cycle_refused));
    env.sb.check(phase_count[PHASE_RISING] > 0 && phase_count[PHASE_RUNNING] > 0 &&
                 phase_count[PHASE_FALLING] > 0, "a handshake phase was never cut by reset");
    env.sb.check(first_cycle_dispatches >= 4,
                 $sformatf("only %0d dispatches in the first cycle after reset", first_cycle_dispatches));
    print_figures(env);
  endfunction
endclass

// Acknowledges against the handshake set ERR_CE_HANDSHAKE and are otherwise ignored
class avc_power_errors_test extends avc_power_base;
  `avc_register_test(avc_power_errors_test, "power_errors")

  int injections;
  int bit_seen;
  logic [ERR_W-1:0] err_now;

  virtual function void configure(avc_env env);
    quiet_knobs(env);
    env.knobs.ce_delay_max = 2;
    env.model.expect_err_bits[ERR_CE_HANDSHAKE] = 1'b1;

    // Silence the design's handshake assertion, which these acknowledges fire on purpose
    $display("cycle %0d: assertion u_power_ctrl a_ce_handshake off", env.cycle);
    $assertoff(0, tb.dut.u_power_ctrl.a_ce_handshake);
  endfunction

  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    super.observe(env, in, out);
    err_now = out.err_status;
  endfunction

  // Flip one acknowledge, wait for the sticky bit, then clear it with a reset
  task inject(avc_env env, int channel, string what);
    int limit;
    env.ce.send_illegal(channel);
    limit = env.cycle + 20;
    while (env.ce.illegal_pending[channel] && env.cycle < limit) env.wait_cycles(1);
    env.sb.check(!env.ce.illegal_pending[channel], {what, ": the controller found no moment for the move"});
    env.wait_cycles(4);
    env.sb.check(env.model.err_predicted[ERR_CE_HANDSHAKE] === 1'b1, {what, ": the model saw no illegal move"});
    env.sb.check(err_now[ERR_CE_HANDSHAKE] === 1'b1,
                 $sformatf("%s: o_err_status %b three cycles after the move", what, err_now));
    if (err_now[ERR_CE_HANDSHAKE] === 1'b1) bit_seen++;
    injections++;
    $display("cycle %0d: %s, o_err_status %b", env.cycle, what, err_now);
  endtask

  task clear(avc_env env);
    env.wait_idle();
    env.wait_cycles(12);
    env.assert_reset(2);
    env.wait_cycles(7);
    env.sb.check(err_now === '0, $sformatf("o_err_status %b after reset", err_now));
  endtask

  // Dispatch that needs the disturbed clock: it waits until the handshake is whole again
  task dispatch_through(avc_env env, avc_instr instr, int channel, string what);
    int from = env.cycle;
    env.scalar.push(instr);
    env.wait_dispatched(instr);
    env.wait_cycles(1);
    $display("cycle %0d: %s: dispatched %0d cycles after it was queued", env.cycle, what, instr.disp_cycle - from);
    figures.push_back($sformatf("%s: dispatch accepted %0d cycles after it was queued", what,
                                instr.disp_cycle - from));
  endtask

  virtual task run(avc_env env);
    avc_instr held;
    int mac = int'(FU_MAC);
    int alu = int'(FU_ALU);

    // Rise with the request low: the request must wait for the acknowledge to fall
    wait_clocks_off(env);
    env.ce.next_delay[mac] = 10;
    inject(env, mac, "MAC acknowledge raised with its request low");
    dispatch_through(env, avc_instr::arith(FU_MAC, EEW_8, 8), mac, "MAC after the stray acknowledge");
    clear(env);

    // Fall with the request high while an entry needs the clock
    wait_clocks_off(env);
    held = avc_instr::arith(FU_ALU, EEW_64, 2);
    held.hold_requests = 1'b1;
    env.scalar.push(held);
    env.wait_dispatched(held);
    env.wait_cycles(6);
    env.ce.next_delay[alu] = 12;
    inject(env, alu, "ALU acknowledge dropped with its request high");
    dispatch_through(env, avc_instr::arith(FU_ALU, EEW_32, 4), alu, "ALU after the dropped acknowledge");
    held.hold_requests = 1'b0;
    clear(env);

    // The same on lanes
    wait_clocks_off(env);
    env.ce.next_delay[NUM_FUS + 3] = 12;
    inject(env, NUM_FUS + 3, "lane 3 acknowledge raised with its request low");
    dispatch_through(env, avc_instr::arith(FU_ALU, EEW_64, 4), NUM_FUS + 3, "every lane after the stray acknowledge");
    clear(env);
    wait_clocks_off(env);
    held = avc_instr::arith(FU_MAC, EEW_64, 1);
    held.hold_requests = 1'b1;
    env.scalar.push(held);
    env.wait_dispatched(held);
    env.wait_cycles(6);
    env.ce.next_delay[NUM_FUS] = 12;
    inject(env, NUM_FUS, "lane 0 acknowledge dropped with its request high");
    dispatch_through(env, avc_instr::arith(FU_MAC, EEW_8, 8), NUM_FUS, "lane 0 after the dropped acknowledge");
    held.hold_requests = 1'b0;
    env.wait_idle();
  endtask

  virtual function void final_check(avc_env env);
    env.sb.check(injections == 4 && bit_seen == 4,
                 $sformatf("%0d of 4 illegal moves sent, ERR_CE_HANDSHAKE seen after %0d", injections, bit_seen));
    figures.push_back($sformatf("illegal acknowledges %0d, ERR_CE_HANDSHAKE set after %0d", injections, bit_seen));
    print_figures(env);
  endfunction
endclass
