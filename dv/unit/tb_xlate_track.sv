// Translation tracker unit testbench

module tb_xlate_track;
  import avc_pkg::*;

  `include "tb_xlate_track_model.svh"

  localparam int MAX_CYCLES = 400000;
  localparam int MAX_PRINTED = 20;

  // Element ranges the load-store unit still owes one entry
  class lsu_job;
    entry_t entry;
    int lo[$];
    int hi[$];

    function new(entry_t en, int chunk);
      int start;
      int size;
      entry = en;
      if (!xlate_track_model::is_memory(en)) return;
      start = int'(en.vstart);
      while (start < int'(en.evl)) begin
        size = $urandom_range(chunk, 1);
        if (start + size > int'(en.evl)) size = int'(en.evl) - start;
        lo.push_back(start);
        hi.push_back(start + size - 1);
        start += size;
      end
    endfunction

    function bit empty();
      return lo.size() == 0;
    endfunction

    // Take one owed element out of its range, for a fault report
    function bit take_element(output int element);
      int pick;
      int lo_part;
      int hi_part;
      if (lo.size() == 0) return 0;
      pick = $urandom_range(lo.size() - 1);
      element = $urandom_range(hi[pick], lo[pick]);
      lo_part = lo[pick];
      hi_part = hi[pick];
      lo.delete(pick);
      hi.delete(pick);
      if (element > lo_part) begin
        lo.push_back(lo_part);
        hi.push_back(element - 1);
      end
      if (element < hi_part) begin
        lo.push_back(element + 1);
        hi.push_back(hi_part);
      end
      return 1;
    endfunction

    // Drop every owed element above a fault, which the unit need not report
    function void drop_above(int element);
      for (int i = lo.size() - 1; i >= 0; i--) begin
        if (lo[i] > element) begin
          lo.delete(i);
          hi.delete(i);
        end
      end
    endfunction

    function void take(output int range_lo, output int range_hi);
      int pick;
      pick = $urandom_range(lo.size() - 1);
      range_lo = lo[pick];
      range_hi = hi[pick];
      lo.delete(pick);
      hi.delete(pick);
    endfunction
  endclass

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  logic test_en;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Op table side
  logic alloc;
  vcu_tag_t alloc_tag;
  entry_t alloc_entry;
  logic [NUM_ENTRIES-1:0] valid;
  logic [NUM_ENTRIES-1:0] kill_mask;
  logic drain;

  // Load-store unit side
  logic [XLATE_PORTS-1:0] xlate_valid;
  xlate_t xlate[XLATE_PORTS];

  // Outputs
  logic [NUM_ENTRIES-1:0] cleared;
  logic [VL_W-1:0] frontier[NUM_ENTRIES];
  logic err_free;
  logic err_range;
  logic [NUM_ENTRIES-1:0] fault_valid;
  logic [VL_W-1:0] fault_elem[NUM_ENTRIES];
  logic [CAUSE_W-1:0] fault_cause[NUM_ENTRIES];
  logic [TVAL_W-1:0] fault_tval[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] settled;

  avc_xlate_track dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_test_en(test_en),
    .i_alloc(alloc),
    .i_alloc_tag(alloc_tag),
    .i_alloc_entry(alloc_entry),
    .i_valid(valid),
    .i_kill_mask(kill_mask),
    .i_drain(drain),
    .i_xlate_valid(xlate_valid),
    .i_xlate(xlate),
    .o_cleared(cleared),
    .o_frontier(frontier),
    .o_err_free(err_free),
    .o_err_range(err_range),
    .o_fault_valid(fault_valid),
    .o_fault_elem(fault_elem),
    .o_fault_cause(fault_cause),
    .o_fault_tval(fault_tval),
    .o_settled(settled)
  );

  // Checker state
  xlate_track_model model = new();
  int errors = 0;
  int err_miss[2][2];
  string err_first[2][2];
  bit err_reported[2];
  int cleared_checks = 0;
  int frontier_checks = 0;
  int fault_checks = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_PRINTED) $error("cycle %0d: %s", cycle, msg);
    else if (errors == MAX_PRINTED + 1) $display("further mismatches are counted only");
  endfunction

  // Compare one error pulse with both allowed latencies
  function automatic void check_err(bit range_kind, logic seen);
    string name;
    name = range_kind ? "o_err_range" : "o_err_free";
    if ($isunknown(seen)) begin
      fail($sformatf("%s is unknown", name));
      return;
    end
    for (int latency = 1; latency <= 2; latency++) begin
      bit want;
      want = model.expected_err(range_kind, cycle - latency);
      if (seen !== want) begin
        if (err_miss[range_kind][latency-1] == 0)
          err_first[range_kind][latency-1] = $sformatf(
              "%s=%0b at cycle %0d, expected %0b for a %0d-cycle latency",
              name, seen, cycle, want, latency);
        err_miss[range_kind][latency-1]++;
      end
    end
    if (err_miss[range_kind][0] > 0 && err_miss[range_kind][1] > 0 && !err_reported[range_kind]) begin
      err_reported[range_kind] = 1;
      fail(err_first[range_kind][0]);
      fail(err_first[range_kind][1]);
    end
  endfunction

  function automatic void check_outputs();
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (!valid[e]) continue;
      if (!model.live[e]) begin
        fail($sformatf("testbench drove valid for tag %0d without an allocation", e));
        continue;
      end
      if (cycle <= model.alloc_cycle[e]) continue;
      cleared_checks++;
      if (cleared[e] !== model.cleared(e))
        fail($sformatf("tag %0d o_cleared=%b, expected %0b (vstart %0d evl %0d class %0d)",
                       e, cleared[e], model.cleared(e), model.entry[e].vstart,
                       model.entry[e].evl, model.entry[e].op_class));

      // Fault record from t+2, settle from t+3
      fault_checks++;
      if (fault_valid[e] !== model.fault_valid[e])
        fail($sformatf("tag %0d o_fault_valid=%b, expected %0b", e, fault_valid[e], model.fault_valid[e]));
      else if (model.fault_valid[e] &&
               (fault_elem[e] !== VL_W'(model.fault_elem[e]) || fault_cause[e] !== model.fault_cause[e] ||
                fault_tval[e] !== model.fault_tval[e]))
        fail($sformatf("tag %0d fault element %0d cause %0d tval %h, expected %0d %0d %h", e,
                       fault_elem[e], fault_cause[e], fault_tval[e], model.fault_elem[e],
                       model.fault_cause[e], model.fault_tval[e]));
      if (settled[e] !== model.settled_out[e])
        fail($sformatf("tag %0d o_settled=%b, expected %0b (fault %0b at %0d, vstart %0d)", e, settled[e],
                       model.settled_out[e], model.fault_valid[e], model.fault_elem[e],
                       model.entry[e].vstart));

      // F may follow the bitmap one cycle later
      frontier_checks++;
      if (frontier[e] !== VL_W'(model.front[e]) && frontier[e] !== VL_W'(model.front_prev[e]))
        fail($sformatf("tag %0d o_frontier=%0d, expected %0d or %0d (vstart %0d evl %0d)",
                       e, frontier[e], model.front[e], model.front_prev[e],
                       model.entry[e].vstart, model.entry[e].evl));
    end
    check_err(0, err_free);
    check_err(1, err_range);
  endfunction

  // Sample mid-cycle, when inputs and registered outputs are stable
  always @(negedge clk) begin
    if (rst_n !== 1'b1) model.reset(cycle);
    else begin
      check_outputs();
      model.cycle_end(cycle, valid, alloc, alloc_tag, alloc_entry, drain, xlate_valid, xlate);
    end
  end

  // Stimulus knobs in percent
  int p_alloc = 40;
  int p_report = 70;
  int p_pair = 20;
  int p_error = 0;
  int p_fault = 3;
  int p_drop_above = 30;
  int p_retire = 30;
  int p_arith = 15;
  int p_empty = 5;
  int p_vstart = 20;
  int p_full = 10;

  // Stimulus knobs per thousand cycles
  int p_abandon = 0;
  int p_kill = 0;
  int p_reset = 0;

  // Stimulus state
  lsu_job job[NUM_ENTRIES];
  longint last_sent[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] retire_mask;
  int drain_left = 0;
  bit realloc_race = 0;
  int reports_after_reset = 0;
  int kills = 0;
  int same_cycle_swaps = 0;
  int faulted_at_finish = 0;

  task automatic clear_inputs();
    alloc = 1'b0;
    alloc_tag = '0;
    alloc_entry = '0;
    kill_mask = '0;
    retire_mask = '0;
    xlate_valid = '0;
    for (int p = 0; p < XLATE_PORTS; p++) xlate[p] = '0;
  endtask

  task automatic next_cycle();
    logic [NUM_ENTRIES-1:0] valid_nxt;
    valid_nxt = valid & ~retire_mask & ~kill_mask;
    if (alloc && !kill_mask[alloc_tag]) valid_nxt[alloc_tag] = 1'b1;
    if (rst_n !== 1'b1) valid_nxt = '0;
    if (rst_n !== 1'b1) drain_left = 0;
    else if (kill_mask != '0) drain_left = KILL_DRAIN;
    else if (drain_left > 0) drain_left--;
    for (int e = 0; e < NUM_ENTRIES; e++) if (!valid_nxt[e]) job[e] = null;
    @(posedge clk);
    #1;
    valid = valid_nxt;
    drain = drain_left > 0;
    clear_inputs();
  endtask

  task automatic idle(int cycles);
    repeat (cycles) next_cycle();
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    clear_inputs();
    repeat (cycles) next_cycle();
    rst_n = 1'b1;
    for (int e = 0; e < NUM_ENTRIES; e++) job[e] = null;
  endtask

  // Entry fields as dispatch would decode them
  function automatic entry_t make_entry(op_class_e op_class, int vstart, int evl);
    entry_t en;
    int per_group;
    en = '0;
    en.stag = SCALAR_TAG_W'($urandom);
    en.op_class = op_class;
    en.mem_mode = MEM_UNIT;
    en.eew = eew_e'($urandom_range(3));
    en.vl = VL_W'(evl);
    en.evl = VL_W'(evl);
    en.vstart = VSTART_W'(vstart);
    per_group = VLEN / (8 << en.eew);
    for (int g = 0; g < MAX_GROUPS; g++)
      en.group_mask[g] = vstart < evl && g >= vstart / per_group && g <= (evl - 1) / per_group;
    en.elem_group_mask = en.group_mask;
    en.lane_mask = '1;
    return en;
  endfunction

  function automatic entry_t random_entry();
    op_class_e op_class;
    int evl;
    int vstart;
    int pick;
    pick = $urandom_range(99);
    if (pick < p_arith) op_class = op_class_e'($urandom_range(4, 2));
    else op_class = $urandom_range(1) ? FU_STORE : FU_LOAD;
    pick = $urandom_range(99);
    if (pick < p_full) evl = MAX_ELEMS;
    else if (pick < p_full + 5) evl = 1;
    else if (pick < 60) evl = $urandom_range(MAX_ELEMS, 1);
    else evl = $urandom_range(32, 1);
    vstart = 0;
    pick = $urandom_range(99);
    if (pick < p_empty) begin
      if ($urandom_range(1)) evl = 0;
      vstart = $urandom_range(MAX_ELEMS - 1, evl < MAX_ELEMS ? evl : MAX_ELEMS - 1);
      if (evl == MAX_ELEMS) evl = vstart;
    end else if (pick < p_empty + p_vstart && evl > 1) begin
      vstart = $urandom_range(evl - 1, 1);
    end
    return make_entry(op_class, vstart, evl);
  endfunction

  // Op table actions
  task automatic do_alloc(vcu_tag_t tag, entry_t en, int chunk);
    alloc = 1'b1;
    alloc_tag = tag;
    alloc_entry = en;
    job[tag] = new(en, chunk);
  endtask

  task automatic do_retire(vcu_tag_t tag);
    retire_mask[tag] = 1'b1;
  endtask

  task automatic send(int port, vcu_tag_t tag, bit fault, int lo, int hi);
    xlate_valid[port] = 1'b1;
    xlate[port].tag = tag;
    xlate[port].fault = fault;
    xlate[port].lo = ELEM_W'(lo);
    xlate[port].hi = ELEM_W'(hi);
    xlate[port].cause = fault ? random_cause() : '0;
    xlate[port].tval = {$urandom, $urandom};
    last_sent[tag] = cycle;
  endtask

  task automatic send_fault(int port, vcu_tag_t tag, int element, logic [CAUSE_W-1:0] cause,
                           logic [TVAL_W-1:0] tval);
    send(port, tag, 1, element, $urandom_range(MAX_ELEMS - 1));
    xlate[port].cause = cause;
    xlate[port].tval = tval;
  endtask

  function automatic logic [CAUSE_W-1:0] random_cause();
    logic [CAUSE_W-1:0] causes[6];
    causes = '{CAUSE_LOAD_MISALIGNED, CAUSE_LOAD_ACCESS, CAUSE_STORE_MISALIGNED, CAUSE_STORE_ACCESS,
               CAUSE_LOAD_PAGE, CAUSE_STORE_PAGE};
    return causes[$urandom_range(5)];
  endfunction

  function automatic bit taken(vcu_tag_t tag);
    return alloc && alloc_tag == tag;
  endfunction

  function automatic bit live_memory(vcu_tag_t tag);
    return valid[tag] && !taken(tag) && job[tag] != null &&
        xlate_track_model::is_memory(job[tag].entry);
  endfunction

  // Pick an erroneous report; falls back to a free tag
  task automatic send_error(int port);
    int kind;
    int tag;
    int vstart;
    int evl;
    bit done;
    kind = $urandom_range(7);
    tag = $urandom_range(NUM_ENTRIES - 1);
    done = 0;
    if (kind == 0 && alloc) begin
      send(port, alloc_tag, $urandom_range(1), 0, $urandom_range(MAX_ELEMS - 1));
      done = 1;
    end else if (kind == 1 && valid[tag] && !taken(tag) && job[tag] != null &&
                 !xlate_track_model::is_memory(job[tag].entry)) begin
      send(port, tag, $urandom_range(1), 0, 0);
      done = 1;
    end else if (kind >= 2 && live_memory(tag)) begin
      vstart = int'(job[tag].entry.vstart);
      evl = int'(job[tag].entry.evl);
      if (vstart >= evl) begin
        send(port, tag, $urandom_range(1), $urandom_range(MAX_ELEMS - 1), MAX_ELEMS - 1);
        done = 1;
      end else if (kind == 2 && vstart > 0) begin
        send(port, tag, 0, $urandom_range(vstart - 1), $urandom_range(evl - 1, vstart));
        done = 1;
      end else if (kind == 3 && evl < MAX_ELEMS) begin
        int hi;
        hi = $urandom_range(MAX_ELEMS - 1, evl);
        send(port, tag, 0, $urandom_range(evl - 1, vstart), hi);
        done = 1;
      end else if (kind == 4 && evl - vstart >= 2) begin
        int lo;
        lo = $urandom_range(evl - 1, vstart + 1);
        send(port, tag, 0, lo, $urandom_range(lo - 1, vstart));
        done = 1;
      end else if (kind == 5 && vstart > 0) begin
        send(port, tag, 1, $urandom_range(vstart - 1), $urandom_range(MAX_ELEMS - 1));
        done = 1;
      end else if (kind == 6 && evl < MAX_ELEMS) begin
        send(port, tag, 1, $urandom_range(MAX_ELEMS - 1, evl), 0);
        done = 1;
      end
    end
    if (!done) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (!valid[e] || taken(vcu_tag_t'(e))) begin
          send(port, vcu_tag_t'(e), $urandom_range(1), $urandom_range(MAX_ELEMS - 1),
               $urandom_range(MAX_ELEMS - 1));
          break;
        end
      end
    end
  endtask

  // Report one owed range, an in-range fault or an error on one port
  task automatic random_report(int port, int pair_tag);
    int candidates[$];
    int tag;
    int lo;
    int hi;
    if ($urandom_range(99) < p_error) begin
      send_error(port);
      return;
    end
    if (drain && $urandom_range(99) < 30) begin
      for (int e = 0; e < NUM_ENTRIES; e++) if (!valid[e]) candidates.push_back(e);
      if (candidates.size() > 0) begin
        send(port, vcu_tag_t'(candidates[$urandom_range(candidates.size() - 1)]), 0, 0, 0);
        return;
      end
    end
    if (pair_tag >= 0 && $urandom_range(99) < p_pair && !job[pair_tag].empty()) tag = pair_tag;
    else begin
      for (int e = 0; e < NUM_ENTRIES; e++)
        if (live_memory(vcu_tag_t'(e)) && !job[e].empty()) candidates.push_back(e);
      if (candidates.size() == 0) return;
      tag = candidates[$urandom_range(candidates.size() - 1)];
    end
    if ($urandom_range(99) < p_fault) begin
      int element;
      void'(job[tag].take_element(element));
      send(port, vcu_tag_t'(tag), 1, element, 0);
      if ($urandom_range(99) < p_drop_above) job[tag].drop_above(element);
      return;
    end
    job[tag].take(lo, hi);
    send(port, vcu_tag_t'(tag), 0, lo, hi);
  endtask

  // One cycle of random op table and load-store unit traffic
  task automatic random_cycle(bit allocate);
    int free_tags[$];
    int kill_count;

    // Retire finished entries, and now and then an unfinished one
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (!valid[e] || job[e] == null) continue;
      if (job[e].empty() && (realloc_race || cycle > last_sent[e] + 1) && $urandom_range(99) < p_retire) do_retire(vcu_tag_t'(e));
      else if ($urandom_range(999) < p_abandon) do_retire(vcu_tag_t'(e));
    end

    // Kill a random set of entries
    if ($urandom_range(999) < p_kill) begin
      kill_count = 0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (valid[e] && !retire_mask[e] && $urandom_range(2) == 0) begin
          kill_mask[e] = 1'b1;
          kill_count++;
        end
      end
      if (kill_count > 0) kills++;
    end

    // Allocate into a free slot or one retiring now
    if (allocate && !drain && $urandom_range(99) < p_alloc) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (kill_mask[e] || (valid[e] && !retire_mask[e])) continue;
        if (!realloc_race && last_sent[e] >= cycle - 1) continue;
        free_tags.push_back(e);
      end
      if (free_tags.size() > 0) begin
        int tag;
        tag = free_tags[$urandom_range(free_tags.size() - 1)];
        if (valid[tag]) same_cycle_swaps++;
        do_alloc(vcu_tag_t'(tag), random_entry(), random_chunk());
        if (p_kill > 0 && kill_mask != '0 && $urandom_range(3) == 0) kill_mask[tag] = 1'b1;
      end
    end

    // Translation reports
    if ($urandom_range(99) < p_report) random_report(0, -1);
    if ($urandom_range(99) < p_report)
      random_report(1, xlate_valid[0] && live_memory(xlate[0].tag) ? int'(xlate[0].tag) : -1);
  endtask

  function automatic int random_chunk();
    case ($urandom_range(4))
      0: return 1;
      1: return 4;
      2: return 16;
      3: return 64;
      default: return MAX_ELEMS;
    endcase
  endfunction

  // Reset under traffic, then a report and an allocation right after it
  task automatic reset_in_traffic();
    int length;
    length = $urandom_range(3, 1);
    $display("cycle %0d: reset for %0d cycles", cycle, length);
    clear_inputs();
    rst_n = 1'b0;
    repeat (length) begin
      if ($urandom_range(1)) send(0, vcu_tag_t'($urandom), 0, 0, $urandom_range(MAX_ELEMS - 1));
      if ($urandom_range(1)) send(1, vcu_tag_t'($urandom), 1, $urandom_range(MAX_ELEMS - 1), 0);
      next_cycle();
    end
    rst_n = 1'b1;
    for (int e = 0; e < NUM_ENTRIES; e++) job[e] = null;

    // First cycle after reset: every tag is free
    reports_after_reset++;
    send(0, vcu_tag_t'($urandom), 0, 0, 0);
    do_alloc(vcu_tag_t'($urandom), make_entry(FU_LOAD, 0, $urandom_range(MAX_ELEMS, 1)), 16);
    next_cycle();
  endtask

  // Report every owed range and check that every live memory entry has cleared
  task automatic finish_jobs();
    bit owed;
    int lo;
    int hi;
    int guard;
    guard = 0;
    do begin
      owed = 0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (!live_memory(vcu_tag_t'(e)) || job[e].empty()) continue;
        owed = 1;
        for (int p = 0; p < XLATE_PORTS; p++) begin
          if (xlate_valid[p] || job[e].empty()) continue;
          job[e].take(lo, hi);
          send(p, vcu_tag_t'(e), 0, lo, hi);
        end
      end
      next_cycle();
      guard++;
    end while (owed && guard < 10000);
    idle(4);
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (!valid[e] || job[e] == null) continue;
      if (model.fault_valid[e]) begin
        faulted_at_finish++;
        if (settled[e] !== 1'b1 || cleared[e] !== 1'b0)
          fail($sformatf("tag %0d owes nothing below its fault at %0d but o_settled=%b o_cleared=%b", e,
                         model.fault_elem[e], settled[e], cleared[e]));
        continue;
      end
      if (cleared[e] !== 1'b1) fail($sformatf("tag %0d owes nothing but is not cleared", e));
      if (xlate_track_model::is_memory(job[e].entry) && frontier[e] !== job[e].entry.evl &&
          job[e].entry.vstart < job[e].entry.evl)
        fail($sformatf("tag %0d owes nothing but o_frontier=%0d, evl %0d", e, frontier[e],
                       job[e].entry.evl));
    end
  endtask

  task automatic retire_all();
    for (int e = 0; e < NUM_ENTRIES; e++) if (valid[e]) do_retire(vcu_tag_t'(e));
    next_cycle();
  endtask

  task automatic run_random(int cycles, string label);
    $display("cycle %0d: %s, %0d cycles of random traffic", cycle, label, cycles);
    for (int i = 0; i < cycles; i++) begin
      if (p_reset > 0 && $urandom_range(999) < p_reset) reset_in_traffic();
      random_cycle(1);
      next_cycle();
      if ((i + 1) % 2000 == 0) progress();
    end
    finish_jobs();
    progress();
    retire_all();
  endtask

  task automatic progress();
    $display("cycle %0d: live %0d, applied %0d, pairs %0d, faults %0d/%0d lowered, settles %0d, err_free %0d, err_range %0d, drops %0d, mismatches %0d",
             cycle, $countones(valid), model.applied, model.pairs_same_entry, model.faults_recorded,
             model.faults_lowered, model.settles, model.err_free_reports, model.err_range_reports,
             model.drain_drops, errors);
  endtask

  // Exact check used by the directed tests
  task automatic expect_cleared(vcu_tag_t tag, bit want, string step);
    if (cleared[tag] !== want)
      fail($sformatf("%s: tag %0d o_cleared=%b, expected %0b", step, tag, cleared[tag], want));
  endtask

  task automatic expect_fault(vcu_tag_t tag, bit want, int element, string step);
    if (fault_valid[tag] !== want)
      fail($sformatf("%s: tag %0d o_fault_valid=%b, expected %0b", step, tag, fault_valid[tag], want));
    else if (want && fault_elem[tag] !== VL_W'(element))
      fail($sformatf("%s: tag %0d o_fault_elem=%0d, expected %0d", step, tag, fault_elem[tag], element));
  endtask

  task automatic expect_settled(vcu_tag_t tag, bit want, string step);
    if (settled[tag] !== want)
      fail($sformatf("%s: tag %0d o_settled=%b, expected %0b", step, tag, settled[tag], want));
  endtask

  task automatic expect_frontier(vcu_tag_t tag, int want, string step);
    if (frontier[tag] !== VL_W'(want))
      fail($sformatf("%s: tag %0d o_frontier=%0d, expected %0d", step, tag, frontier[tag], want));
  endtask

  // Keep the design's protocol assertions quiet where a test sends bad reports on purpose
  task automatic allow_protocol_errors();
    $display("protocol assertions a_xlate_not_free and a_xlate_in_range are off");
    $assertoff(0, tb_xlate_track.dut.a_xlate_not_free);
    $assertoff(0, tb_xlate_track.dut.a_xlate_in_range);
  endtask

  task automatic require(string what, int count);
    $display("  %s: %0d", what, count);
    if (count == 0) fail($sformatf("test never exercised: %s", what));
  endtask

  `include "tb_xlate_track_tests.svh"

  // Test selector
  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    $display("tb_xlate_track: test %s", test_name);
    for (int e = 0; e < NUM_ENTRIES; e++) last_sent[e] = -10;
    test_en = 1'b0;
    valid = '0;
    drain = 1'b0;
    do_reset(3);
    run_test(test_name);
    idle(4);
    $display("checked o_cleared %0d times, o_frontier %0d times and the fault outputs %0d times",
             cleared_checks, frontier_checks, fault_checks);
    for (int kind = 0; kind < 2; kind++) begin
      string name;
      name = kind ? "o_err_range" : "o_err_free";
      if (err_miss[kind][0] == 0 && err_miss[kind][1] == 0) $display("%s never pulsed", name);
      else if (err_miss[kind][0] == 0) $display("%s latency 1 cycle", name);
      else if (err_miss[kind][1] == 0) $display("%s latency 2 cycles", name);
    end
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED with %0d mismatches", errors);
      $error("%0d mismatches", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", MAX_CYCLES);
  end

endmodule
