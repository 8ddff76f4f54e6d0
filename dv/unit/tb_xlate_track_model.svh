// Translation tracker reference model

typedef enum int {
  REPORT_APPLY,
  REPORT_FAULT,
  REPORT_DROP,
  REPORT_ERR_FREE,
  REPORT_ERR_RANGE,
  REPORT_IGNORED
} report_kind_e;

class xlate_track_model;
  localparam int HISTORY = 8;

  entry_t entry[NUM_ENTRIES];
  logic [MAX_ELEMS-1:0] bits[NUM_ENTRIES];
  bit live[NUM_ENTRIES];
  longint alloc_cycle[NUM_ENTRIES];
  int front[NUM_ENTRIES];
  int front_prev[NUM_ENTRIES];

  // Lowest recorded fault and the settle flag one stage behind it
  bit fault_valid[NUM_ENTRIES];
  int fault_elem[NUM_ENTRIES];
  logic [CAUSE_W-1:0] fault_cause[NUM_ENTRIES];
  logic [TVAL_W-1:0] fault_tval[NUM_ENTRIES];
  bit settled_out[NUM_ENTRIES];

  bit stage_valid[XLATE_PORTS];
  xlate_t stage[XLATE_PORTS];

  bit err_free_hist[HISTORY];
  bit err_range_hist[HISTORY];
  longint hist_cycle[HISTORY];
  longint last_reset;

  int applied;
  int faults_accepted;
  int pairs_same_entry;
  int drain_drops;
  int err_free_reports;
  int err_range_reports;
  int realloc_overrides;
  int first_elem_cleared;
  int last_elem_cleared;
  int allocs_empty;
  int allocs_vstart;
  int allocs_arith;
  int faults_recorded;
  int faults_lowered;
  int faults_ignored_higher;
  int faults_on_cleared;
  int settles;
  int resets;
  report_kind_e last_kind[XLATE_PORTS];

  function new();
    last_reset = -1;
    for (int i = 0; i < HISTORY; i++) hist_cycle[i] = -1;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      live[e] = 0;
      bits[e] = '0;
      alloc_cycle[e] = -1;
      fault_valid[e] = 0;
      settled_out[e] = 0;
    end
    for (int p = 0; p < XLATE_PORTS; p++) stage_valid[p] = 0;
  endfunction

  static function bit is_memory(entry_t en);
    return en.op_class == FU_LOAD || en.op_class == FU_STORE;
  endfunction

  // Mask of elements [lo, hi_excl)
  static function logic [MAX_ELEMS-1:0] span(int lo, int hi_excl);
    logic [MAX_ELEMS:0] upper;
    logic [MAX_ELEMS:0] lower;
    if (hi_excl <= lo) return '0;
    upper = ({(MAX_ELEMS + 1) {1'b1}} << hi_excl);
    lower = ({(MAX_ELEMS + 1) {1'b1}} << lo);
    return MAX_ELEMS'(lower & ~upper);
  endfunction

  function bit cleared(int e);
    logic [MAX_ELEMS-1:0] need;
    if (!is_memory(entry[e])) return 1;
    if (entry[e].vstart >= entry[e].evl) return 1;
    if (fault_valid[e]) return 0;
    need = span(int'(entry[e].vstart), int'(entry[e].evl));
    return (bits[e] & need) == need;
  endfunction

  // Recorded fault with every element in [vstart, f) cleared
  function bit settle_now(int e);
    logic [MAX_ELEMS-1:0] need;
    if (!is_memory(entry[e]) || !fault_valid[e]) return 0;
    need = span(int'(entry[e].vstart), fault_elem[e]);
    return (bits[e] & need) == need;
  endfunction

  function int frontier_of(int e);
    int f;
    f = int'(entry[e].vstart);
    while (f < int'(entry[e].evl) && bits[e][f]) f++;
    if (f > int'(entry[e].evl)) f = int'(entry[e].evl);
    return f;
  endfunction

  function void reset(longint cycle);
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      live[e] = 0;
      fault_valid[e] = 0;
      settled_out[e] = 0;
    end
    for (int p = 0; p < XLATE_PORTS; p++) stage_valid[p] = 0;
    if (last_reset != cycle - 1) resets++;
    last_reset = cycle;
  endfunction

  function bit expected_err(bit range_kind, longint cycle);
    int slot;
    if (cycle <= last_reset || cycle < 0) return 0;
    slot = int'(cycle % HISTORY);
    if (hist_cycle[slot] != cycle) return 0;
    return range_kind ? err_range_hist[slot] : err_free_hist[slot];
  endfunction

  function report_kind_e classify(xlate_t x, logic [NUM_ENTRIES-1:0] valid, logic alloc,
                                  vcu_tag_t alloc_tag, logic drain);
    entry_t en;
    bit free;
    free = !valid[x.tag] || (alloc && alloc_tag == x.tag) || !live[x.tag];
    if (!free && !is_memory(entry[x.tag])) return REPORT_ERR_FREE;
    if (free) return drain ? REPORT_DROP : REPORT_ERR_FREE;
    en = entry[x.tag];
    if (x.fault) begin
      if (x.lo < en.vstart || int'(x.lo) >= int'(en.evl)) return REPORT_ERR_RANGE;
      return REPORT_FAULT;
    end
    if (x.lo < en.vstart || int'(x.hi) >= int'(en.evl) || x.lo > x.hi) return REPORT_ERR_RANGE;
    return REPORT_APPLY;
  endfunction

  // Advance from the end of one active cycle to the start of the next
  function void cycle_end(longint cycle, logic [NUM_ENTRIES-1:0] valid, logic alloc,
                          vcu_tag_t alloc_tag, entry_t alloc_entry, logic drain,
                          logic [XLATE_PORTS-1:0] xlate_valid, xlate_t xlate[XLATE_PORTS]);
    int slot;
    bit any_free;
    bit any_range;
    bit accept[XLATE_PORTS];
    bit was_cleared[NUM_ENTRIES];

    // Classify this cycle's reports
    any_free = 0;
    any_range = 0;
    for (int p = 0; p < XLATE_PORTS; p++) begin
      accept[p] = 0;
      last_kind[p] = REPORT_IGNORED;
      if (!xlate_valid[p]) continue;
      last_kind[p] = classify(xlate[p], valid, alloc, alloc_tag, drain);
      case (last_kind[p])
        REPORT_APPLY: accept[p] = 1;
        REPORT_FAULT: begin
          accept[p] = 1;
          faults_accepted++;
        end
        REPORT_DROP: drain_drops++;
        REPORT_ERR_FREE: begin
          any_free = 1;
          err_free_reports++;
        end
        REPORT_ERR_RANGE: begin
          any_range = 1;
          err_range_reports++;
        end
        default: ;
      endcase
    end
    if (accept[0] && accept[1] && xlate[0].tag == xlate[1].tag) pairs_same_entry++;
    slot = int'(cycle % HISTORY);
    hist_cycle[slot] = cycle;
    err_free_hist[slot] = any_free;
    err_range_hist[slot] = any_range;

    // Settle follows the state seen in this cycle, one stage later
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      bit now;
      now = live[e] && settle_now(e);
      if (now && !settled_out[e]) settles++;
      settled_out[e] = now;
    end

    // Apply last cycle's reports to the bitmap and the fault record
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      front_prev[e] = front[e];
      was_cleared[e] = live[e] && cleared(e);
    end
    for (int p = 0; p < XLATE_PORTS; p++) begin
      if (!stage_valid[p]) continue;
      if (alloc && alloc_tag == stage[p].tag) begin
        realloc_overrides++;
        continue;
      end
      if (stage[p].fault) begin
        apply_fault(stage[p], was_cleared[stage[p].tag]);
        continue;
      end
      bits[stage[p].tag] |= span(int'(stage[p].lo), int'(stage[p].hi) + 1);
      applied++;
      if (stage[p].lo == 0) first_elem_cleared++;
      if (int'(stage[p].hi) == MAX_ELEMS - 1) last_elem_cleared++;
    end

    // Allocation starts an entry with nothing cleared and no fault
    if (alloc) begin
      entry[alloc_tag] = alloc_entry;
      bits[alloc_tag] = '0;
      fault_valid[alloc_tag] = 0;
      settled_out[alloc_tag] = 0;
      live[alloc_tag] = 1;
      alloc_cycle[alloc_tag] = cycle;
      if (!is_memory(alloc_entry)) allocs_arith++;
      else if (alloc_entry.vstart >= alloc_entry.evl) allocs_empty++;
      else if (alloc_entry.vstart != 0) allocs_vstart++;
    end

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (!live[e]) continue;
      front[e] = frontier_of(e);
      if (alloc && alloc_tag == e) front_prev[e] = front[e];
    end

    // Register this cycle's accepted reports
    for (int p = 0; p < XLATE_PORTS; p++) begin
      stage_valid[p] = accept[p];
      stage[p] = xlate[p];
    end
  endfunction

  // Lower fault replaces the record; one at or above it, or on a cleared entry, is dropped
  function void apply_fault(xlate_t x, bit entry_cleared);
    int e;
    e = int'(x.tag);
    if (entry_cleared) begin
      faults_on_cleared++;
      return;
    end
    if (fault_valid[e] && int'(x.lo) >= fault_elem[e]) begin
      faults_ignored_higher++;
      return;
    end
    if (fault_valid[e]) faults_lowered++;
    else faults_recorded++;
    fault_valid[e] = 1;
    fault_elem[e] = int'(x.lo);
    fault_cause[e] = x.cause;
    fault_tval[e] = x.tval;
  endfunction
endclass
