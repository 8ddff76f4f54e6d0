// Translation tracker

module avc_xlate_track
  import avc_pkg::VL_W;
  import avc_pkg::VSTART_W;
  import avc_pkg::ELEM_W;
  import avc_pkg::CAUSE_W;
  import avc_pkg::TVAL_W;
  import avc_pkg::FU_LOAD;
  import avc_pkg::FU_STORE;
  import avc_pkg::vcu_tag_t;
  import avc_pkg::entry_t;
  import avc_pkg::xlate_t;
#(
    parameter int NUM_ENTRIES = avc_pkg::NUM_ENTRIES,
    // verilator lint_off UNUSEDPARAM
    // Group sizes are not used here, and stay for the common unit parameter set.
    parameter int VLEN = avc_pkg::VLEN,
    parameter int MAX_GROUPS = avc_pkg::MAX_GROUPS,
    // verilator lint_on UNUSEDPARAM
    parameter int MAX_ELEMS = avc_pkg::MAX_ELEMS,
    parameter int XLATE_PORTS = avc_pkg::XLATE_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Allocation
    input logic     i_alloc,
    input vcu_tag_t i_alloc_tag,
    // verilator lint_off UNUSEDSIGNAL
    // Only the op class, vstart and evl are read.
    input entry_t   i_alloc_entry,
    // verilator lint_on UNUSEDSIGNAL

    // Table state
    input logic [NUM_ENTRIES-1:0] i_valid,
    input logic [NUM_ENTRIES-1:0] i_kill_mask,
    input logic                   i_drain,

    // Translation reports
    input logic   [XLATE_PORTS-1:0] i_xlate_valid,
    input xlate_t                   i_xlate      [XLATE_PORTS],

    // Entry state
    output logic [NUM_ENTRIES-1:0] o_cleared,
    output logic [VL_W-1:0] o_frontier[NUM_ENTRIES],

    // Lowest fault
    output logic [NUM_ENTRIES-1:0] o_fault_valid,
    output logic [VL_W-1:0] o_fault_elem[NUM_ENTRIES],
    output logic [CAUSE_W-1:0] o_fault_cause[NUM_ENTRIES],
    output logic [TVAL_W-1:0] o_fault_tval[NUM_ENTRIES],
    output logic [NUM_ENTRIES-1:0] o_settled,

    // Protocol errors
    output logic o_err_range,
    output logic o_err_free
);

  localparam int ELEMS_W = $clog2(MAX_ELEMS);
  localparam int CHUNK_W = ELEMS_W / 2;
  localparam int CHUNK = 2 ** CHUNK_W;
  localparam int NUM_CHUNKS = MAX_ELEMS / CHUNK;
  localparam int CHUNK_INDEX_W = ELEMS_W - CHUNK_W;

  typedef logic [MAX_ELEMS-1:0] bitmap_t;
  typedef logic [ELEMS_W-1:0] elem_t;

  // Decode a value to a thermometer with bit i set for i >= value
  // It is built by doubling, one gate level per value bit, so no comparator is needed.
  function automatic bitmap_t thermo_ge(elem_t value);
    bitmap_t therm;
    therm = '0;
    therm[0] = 1'b1;
    for (int k = 0; k < ELEMS_W; k++) begin
      for (int i = 0; i < 2 ** k; i++) begin
        therm[i+2**k] = therm[i] | !value[k];
        therm[i] = therm[i] & !value[k];
      end
    end
    return therm;
  endfunction

  // Decode a value to a thermometer with bit i set for i <= value
  function automatic bitmap_t thermo_le(elem_t value);
    bitmap_t reversed;
    bitmap_t therm;
    reversed = thermo_ge(~value);
    for (int i = 0; i < MAX_ELEMS; i++) begin
      therm[i] = reversed[MAX_ELEMS-1-i];
    end
    return therm;
  endfunction

  // Decode an element count to a thermometer with bit i set for i < count
  function automatic bitmap_t thermo_lt(logic [ELEMS_W:0] count);
    return count[ELEMS_W] ? '1 : ~thermo_ge(count[ELEMS_W-1:0]);
  endfunction

  // Find the lowest clear bit of a bitmap that is not all ones
  // The chunk flags and the index inside every chunk are found in parallel.
  function automatic elem_t lowest_zero(bitmap_t bits);
    logic [NUM_CHUNKS-1:0] chunk_full;
    logic [CHUNK_W-1:0] inner[NUM_CHUNKS];
    logic [CHUNK_INDEX_W-1:0] chunk_index;
    logic [CHUNK_W-1:0] inner_index;
    for (int c = 0; c < NUM_CHUNKS; c++) begin
      chunk_full[c] = &bits[c*CHUNK+:CHUNK];
      inner[c] = '0;
      for (int i = CHUNK - 1; i >= 0; i--) begin
        if (!bits[c*CHUNK+i]) inner[c] = CHUNK_W'(i);
      end
    end
    chunk_index = '0;
    for (int c = NUM_CHUNKS - 1; c >= 0; c--) begin
      if (!chunk_full[c]) chunk_index = CHUNK_INDEX_W'(c);
    end
    inner_index = '0;
    for (int c = 0; c < NUM_CHUNKS; c++) begin
      if (chunk_index == CHUNK_INDEX_W'(c)) inner_index = inner[c];
    end
    return {chunk_index, inner_index};
  endfunction

  // Dispatch decode
  logic [NUM_ENTRIES-1:0] alloc_hit;
  logic alloc_mem;
  logic alloc_empty;
  logic [VL_W-1:0] alloc_frontier;

  // Per-entry range, written at dispatch
  logic [NUM_ENTRIES-1:0] mem_r;
  logic [VSTART_W-1:0] vstart_r[NUM_ENTRIES];
  logic [VL_W-1:0] evl_r[NUM_ENTRIES];

  // Report checks
  logic [NUM_ENTRIES-1:0] xlate_hit[XLATE_PORTS];
  logic [XLATE_PORTS-1:0] xlate_free;
  logic [XLATE_PORTS-1:0] xlate_arith;
  logic [XLATE_PORTS-1:0] xlate_killed;
  logic [XLATE_PORTS-1:0] xlate_outside;
  logic [XLATE_PORTS-1:0] xlate_accept;
  logic [XLATE_PORTS-1:0] xlate_err_free;
  logic [XLATE_PORTS-1:0] xlate_err_range;
  logic err_free_r;
  logic err_range_r;

  // Report register
  logic [XLATE_PORTS-1:0] rep_valid_r;
  vcu_tag_t rep_tag_r[XLATE_PORTS];
  logic [XLATE_PORTS-1:0] rep_fault_r;
  elem_t rep_lo_r[XLATE_PORTS];
  elem_t rep_hi_r[XLATE_PORTS];
  logic [CAUSE_W-1:0] rep_cause_r[XLATE_PORTS];
  logic [TVAL_W-1:0] rep_tval_r[XLATE_PORTS];

  // Bitmap update
  logic init_r;
  vcu_tag_t init_tag_r;
  logic [NUM_ENTRIES-1:0] init_hit;
  elem_t init_vstart;
  logic [ELEMS_W:0] init_evl;
  bitmap_t init_bitmap;
  logic [XLATE_PORTS-1:0] rep_live;
  logic [NUM_ENTRIES-1:0] rep_entry[XLATE_PORTS];
  logic [NUM_ENTRIES-1:0] rep_hit[XLATE_PORTS];
  bitmap_t rep_mask[XLATE_PORTS];
  logic [NUM_ENTRIES-1:0] bitmap_enable;
  logic [NUM_ENTRIES-1:0] report_enable;
  bitmap_t bitmap_nxt[NUM_ENTRIES];
  bitmap_t bitmap_r[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] cleared_nxt;
  logic [NUM_ENTRIES-1:0] cleared_r;

  // Fault update
  logic [XLATE_PORTS-1:0] fault_hit;
  logic [XLATE_PORTS-1:0] fault_lower;
  logic [XLATE_PORTS-1:0] fault_win;
  logic [XLATE_PORTS-1:0] cur_fault_valid;
  elem_t cur_fault_elem[XLATE_PORTS];
  logic [XLATE_PORTS-1:0] new_fault_valid;
  elem_t new_fault_elem[XLATE_PORTS];
  logic [NUM_ENTRIES-1:0] fault_write;
  logic [NUM_ENTRIES-1:0] fault_from_last;
  logic [NUM_ENTRIES-1:0] fault_valid_r;
  elem_t fault_elem_r[NUM_ENTRIES];

  // Frontier and settle update
  logic [XLATE_PORTS-1:0] upd_valid_r;
  vcu_tag_t upd_tag_r[XLATE_PORTS];
  logic [XLATE_PORTS-1:0] upd_fault_valid_r;
  elem_t upd_fault_elem_r[XLATE_PORTS];
  logic [XLATE_PORTS-1:0] upd_settled;
  logic [NUM_ENTRIES-1:0] settled_enable;
  logic [NUM_ENTRIES-1:0] settled_nxt;
  logic [NUM_ENTRIES-1:0] settled_r;
  logic [NUM_ENTRIES-1:0] upd_hit[XLATE_PORTS];
  logic [VL_W-1:0] upd_frontier[XLATE_PORTS];
  logic [NUM_ENTRIES-1:0] frontier_enable;
  logic [VL_W-1:0] frontier_nxt[NUM_ENTRIES];
  logic [VL_W-1:0] frontier_r[NUM_ENTRIES];

  // Decode the dispatched entry
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      alloc_hit[e] = i_alloc && (i_alloc_tag == vcu_tag_t'(e));
    end
    alloc_mem = (i_alloc_entry.op_class == FU_LOAD) || (i_alloc_entry.op_class == FU_STORE);
    alloc_empty = VL_W'(i_alloc_entry.vstart) >= i_alloc_entry.evl;
    alloc_frontier = alloc_empty ? i_alloc_entry.evl : VL_W'(i_alloc_entry.vstart);
  end

  // Store the element range of every entry
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_range
    logic gclk;
    logic mem;
    logic [VSTART_W-1:0] vstart;
    logic [VL_W-1:0] evl;

    avc_clock_gate #(
        .FLOPS(1 + VSTART_W + VL_W)
    ) u_range_gate (
        .i_clk    (i_clk),
        .i_enable (alloc_hit[e]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    always_ff @(posedge gclk) begin
      mem <= alloc_mem;
      vstart <= i_alloc_entry.vstart;
      evl <= i_alloc_entry.evl;
    end

    assign mem_r[e] = mem;
    assign vstart_r[e] = vstart;
    assign evl_r[e] = evl;
  end

  // Check each report against its entry
  always_comb begin
    for (int p = 0; p < XLATE_PORTS; p++) begin
      logic entry_valid;
      logic entry_mem;
      logic [VSTART_W-1:0] entry_vstart;
      logic [VL_W-1:0] entry_evl;
      logic [VL_W-1:0] lo;
      logic [VL_W-1:0] hi;

      entry_valid = 1'b0;
      entry_mem = 1'b0;
      entry_vstart = '0;
      entry_evl = '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        xlate_hit[p][e] = i_xlate[p].tag == vcu_tag_t'(e);
        entry_valid = entry_valid | (xlate_hit[p][e] & i_valid[e] & !alloc_hit[e]);
        entry_mem = entry_mem | (xlate_hit[p][e] & mem_r[e]);
        entry_vstart = entry_vstart | ({VSTART_W{xlate_hit[p][e]}} & vstart_r[e]);
        entry_evl = entry_evl | ({VL_W{xlate_hit[p][e]}} & evl_r[e]);
      end
      xlate_killed[p] = |(xlate_hit[p] & i_kill_mask);

      lo = VL_W'(i_xlate[p].lo);
      hi = VL_W'(i_xlate[p].hi);
      if (i_xlate[p].fault) begin
        xlate_outside[p] = (lo < VL_W'(entry_vstart)) || (lo >= entry_evl);
      end else begin
        xlate_outside[p] = (lo < VL_W'(entry_vstart)) || (hi >= entry_evl) || (lo > hi);
      end

      xlate_free[p] = !entry_valid;
      xlate_arith[p] = entry_valid && !entry_mem;
      xlate_err_free[p] = i_xlate_valid[p] && ((xlate_free[p] && !i_drain) || xlate_arith[p]);
      xlate_err_range[p] = i_xlate_valid[p] && entry_valid && entry_mem && xlate_outside[p];
      xlate_accept[p] = i_xlate_valid[p] && entry_valid && entry_mem && !xlate_outside[p] &&
          !xlate_killed[p];
    end
  end

  // Register the error pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_free_r  <= 1'b0;
      err_range_r <= 1'b0;
    end else begin
      err_free_r  <= |xlate_err_free;
      err_range_r <= |xlate_err_range;
    end
  end

  assign o_err_free  = err_free_r;
  assign o_err_range = err_range_r;

  // Register the accepted reports
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_valid_r <= '0;
    end else begin
      rep_valid_r <= xlate_accept;
    end
  end

  for (genvar p = 0; p < XLATE_PORTS; p++) begin : gen_report
    logic report_gclk;
    logic cause_gclk;
    vcu_tag_t tag;
    logic fault;
    elem_t lo;
    elem_t hi;
    logic [CAUSE_W-1:0] cause;
    logic [TVAL_W-1:0] tval;

    avc_clock_gate #(
        .FLOPS($bits(vcu_tag_t) + 1 + 2 * ELEMS_W)
    ) u_report_gate (
        .i_clk    (i_clk),
        .i_enable (xlate_accept[p]),
        .i_test_en(i_test_en),
        .o_gclk   (report_gclk)
    );

    always_ff @(posedge report_gclk) begin
      tag <= i_xlate[p].tag;
      fault <= i_xlate[p].fault;
      lo <= i_xlate[p].lo[ELEMS_W-1:0];
      hi <= i_xlate[p].hi[ELEMS_W-1:0];
    end

    avc_clock_gate #(
        .FLOPS(CAUSE_W + TVAL_W)
    ) u_cause_gate (
        .i_clk    (i_clk),
        .i_enable (xlate_accept[p] && i_xlate[p].fault),
        .i_test_en(i_test_en),
        .o_gclk   (cause_gclk)
    );

    always_ff @(posedge cause_gclk) begin
      cause <= i_xlate[p].cause;
      tval  <= i_xlate[p].tval;
    end

    assign rep_tag_r[p] = tag;
    assign rep_fault_r[p] = fault;
    assign rep_lo_r[p] = lo;
    assign rep_hi_r[p] = hi;
    assign rep_cause_r[p] = cause;
    assign rep_tval_r[p] = tval;
  end

  // Register the bitmap initialization of a memory entry with elements
  // The bitmap is written one cycle after dispatch, in the same stage as
  // reports, so that the dispatch path carries no 256-bit decode.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= 1'b0;
    end else begin
      init_r <= i_alloc && alloc_mem && !alloc_empty && !(|(alloc_hit & i_kill_mask));
    end
  end

  logic init_gclk;

  avc_clock_gate #(
      .FLOPS($bits(vcu_tag_t))
  ) u_init_gate (
      .i_clk    (i_clk),
      .i_enable (i_alloc),
      .i_test_en(i_test_en),
      .o_gclk   (init_gclk)
  );

  always_ff @(posedge init_gclk) begin
    init_tag_r <= i_alloc_tag;
  end

  // Build the initial bitmap
  // Elements outside [vstart, evl) start cleared, so cleared is a plain AND
  // over the bitmap and the frontier is its lowest clear bit.
  always_comb begin
    init_vstart = '0;
    init_evl = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      init_hit[e] = init_r && (init_tag_r == vcu_tag_t'(e));
      init_vstart = init_vstart | ({ELEMS_W{init_tag_r == vcu_tag_t'(e)}} & vstart_r[e][ELEMS_W-1:0]);
      init_evl = init_evl | ({(ELEMS_W + 1) {init_tag_r == vcu_tag_t'(e)}} & evl_r[e][ELEMS_W:0]);
    end
    init_bitmap = ~(thermo_ge(init_vstart) & thermo_lt(init_evl));
  end

  // Decode the registered reports
  // An entry retired or killed since the report drops it. An entry given to a
  // new dispatch in this cycle drops it too, but that is applied late: the
  // dispatch rewrites the cleared and fault valid bits and the bitmap itself,
  // and masks the update stage, so the late allocate stays off the bitmap
  // merge.
  logic [XLATE_PORTS-1:0] rep_any;

  always_comb begin
    for (int p = 0; p < XLATE_PORTS; p++) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        rep_entry[p][e] = rep_valid_r[p] && (rep_tag_r[p] == vcu_tag_t'(e)) && i_valid[e];
        rep_hit[p][e]   = rep_entry[p][e] && !rep_fault_r[p];
      end
      rep_any[p]  = |rep_entry[p];
      rep_live[p] = |(rep_entry[p] & ~alloc_hit);
      rep_mask[p] = thermo_ge(rep_lo_r[p]) & thermo_le(rep_hi_r[p]);
    end
  end

  // Merge reports into the bitmaps
  // A recorded fault keeps the entry from clearing, even if the load-store
  // unit wrongly reports the faulting element as cleared.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      bitmap_t merged;
      merged = bitmap_r[e];
      report_enable[e] = 1'b0;
      for (int p = 0; p < XLATE_PORTS; p++) begin
        if (rep_hit[p][e]) merged = merged | rep_mask[p];
        report_enable[e] = report_enable[e] | rep_hit[p][e];
      end
      bitmap_nxt[e] = init_hit[e] ? init_bitmap : merged;
      bitmap_enable[e] = init_hit[e] | report_enable[e];
      cleared_nxt[e] = (&merged) && !fault_valid_r[e] && !fault_write[e];
    end
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_bitmap
    logic gclk;
    bitmap_t bits;

    avc_clock_gate #(
        .FLOPS(MAX_ELEMS)
    ) u_bitmap_gate (
        .i_clk    (i_clk),
        .i_enable (bitmap_enable[e]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    always_ff @(posedge gclk) begin
      bits <= bitmap_nxt[e];
    end

    assign bitmap_r[e] = bits;
  end

  // Update the cleared bits
  // The bank runs in reset, and otherwise only on a dispatch or a report.
  logic cleared_gclk;
  logic [NUM_ENTRIES-1:0] cleared_update;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (alloc_hit[e]) begin
        cleared_update[e] = !alloc_mem || alloc_empty;
      end else if (report_enable[e]) begin
        cleared_update[e] = cleared_nxt[e];
      end else begin
        cleared_update[e] = cleared_r[e];
      end
    end
  end

  avc_clock_gate #(
      .FLOPS(NUM_ENTRIES)
  ) u_cleared_gate (
      .i_clk    (i_clk),
      .i_enable (!i_rst_n || i_alloc || (|report_enable)),
      .i_test_en(i_test_en),
      .o_gclk   (cleared_gclk)
  );

  always_ff @(posedge cleared_gclk) begin
    if (!i_rst_n) begin
      cleared_r <= '0;
    end else begin
      cleared_r <= cleared_update;
    end
  end

  assign o_cleared = cleared_r;

  // Compare each fault report with the recorded fault of its entry
  // A report below the record wins, and of two winning reports for one entry
  // the lower one, with port 0 on a tie. A fault for an entry that has
  // already cleared is dropped, because every element was reported once.
  always_comb begin
    logic same_entry;
    logic last_lower;

    for (int p = 0; p < XLATE_PORTS; p++) begin
      cur_fault_valid[p] = |(rep_entry[p] & fault_valid_r);
      cur_fault_elem[p]  = '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        cur_fault_elem[p] = cur_fault_elem[p] | ({ELEMS_W{rep_tag_r[p] == vcu_tag_t'(e)}} &
                                                 fault_elem_r[e]);
      end
      fault_hit[p]   = rep_fault_r[p] && rep_any[p] && !(|(rep_entry[p] & cleared_r));
      fault_lower[p] = fault_hit[p] && (!cur_fault_valid[p] || (rep_lo_r[p] < cur_fault_elem[p]));
    end

    same_entry = rep_tag_r[0] == rep_tag_r[XLATE_PORTS-1];
    last_lower = rep_lo_r[XLATE_PORTS-1] < rep_lo_r[0];
    fault_win  = fault_lower;
    if (XLATE_PORTS == 2 && same_entry) begin
      fault_win[0] = fault_lower[0] && !(fault_lower[XLATE_PORTS-1] && last_lower);
      fault_win[XLATE_PORTS-1] = fault_lower[XLATE_PORTS-1] && !(fault_lower[0] && !last_lower);
    end

    // Fault record of each reported entry after this cycle
    for (int p = 0; p < XLATE_PORTS; p++) begin
      new_fault_valid[p] = cur_fault_valid[p];
      new_fault_elem[p]  = cur_fault_elem[p];
      for (int q = 0; q < XLATE_PORTS; q++) begin
        if (fault_win[q] && (q == p || rep_tag_r[q] == rep_tag_r[p])) begin
          new_fault_valid[p] = 1'b1;
          new_fault_elem[p]  = rep_lo_r[q];
        end
      end
    end

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      fault_write[e] = 1'b0;
      fault_from_last[e] = 1'b0;
      for (int p = 0; p < XLATE_PORTS; p++) begin
        fault_write[e] = fault_write[e] | (fault_win[p] && rep_entry[p][e]);
      end
      fault_from_last[e] = fault_win[XLATE_PORTS-1] && rep_entry[XLATE_PORTS-1][e];
    end
  end

  // Store the lowest fault of every entry
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_fault
    logic gclk;
    elem_t elem;
    logic [CAUSE_W-1:0] cause;
    logic [TVAL_W-1:0] tval;

    avc_clock_gate #(
        .FLOPS(ELEMS_W + CAUSE_W + TVAL_W)
    ) u_fault_gate (
        .i_clk    (i_clk),
        .i_enable (fault_write[e]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    always_ff @(posedge gclk) begin
      if (fault_from_last[e]) begin
        elem  <= rep_lo_r[XLATE_PORTS-1];
        cause <= rep_cause_r[XLATE_PORTS-1];
        tval  <= rep_tval_r[XLATE_PORTS-1];
      end else begin
        elem  <= rep_lo_r[0];
        cause <= rep_cause_r[0];
        tval  <= rep_tval_r[0];
      end
    end

    assign fault_elem_r[e]  = elem;
    assign o_fault_elem[e]  = VL_W'(elem);
    assign o_fault_cause[e] = cause;
    assign o_fault_tval[e]  = tval;
  end

  logic fault_valid_gclk;

  avc_clock_gate #(
      .FLOPS(NUM_ENTRIES)
  ) u_fault_valid_gate (
      .i_clk    (i_clk),
      .i_enable (!i_rst_n || i_alloc || (|fault_write)),
      .i_test_en(i_test_en),
      .o_gclk   (fault_valid_gclk)
  );

  always_ff @(posedge fault_valid_gclk) begin
    if (!i_rst_n) begin
      fault_valid_r <= '0;
    end else begin
      fault_valid_r <= (fault_valid_r | fault_write) & ~alloc_hit;
    end
  end

  assign o_fault_valid = fault_valid_r;

  // Register which entries changed their bitmap or fault
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= '0;
    end else begin
      upd_valid_r <= rep_live;
    end
  end

  for (genvar p = 0; p < XLATE_PORTS; p++) begin : gen_update
    logic gclk;
    vcu_tag_t tag;
    logic fault_valid;
    elem_t fault_elem;

    avc_clock_gate #(
        .FLOPS($bits(vcu_tag_t) + 1 + ELEMS_W)
    ) u_update_gate (
        .i_clk    (i_clk),
        .i_enable (rep_live[p]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    always_ff @(posedge gclk) begin
      tag <= rep_tag_r[p];
      fault_valid <= new_fault_valid[p];
      fault_elem <= new_fault_elem[p];
    end

    assign upd_tag_r[p] = tag;
    assign upd_fault_valid_r[p] = fault_valid;
    assign upd_fault_elem_r[p] = fault_elem;
  end

  // Encode the frontier and settle the fault of each changed entry
  // One encoder a port is shared by all entries, because at most that many
  // entries change in a cycle. The settle reads the bitmap directly, with the
  // elements at or above f masked, so it does not wait for the frontier.
  // Elements below vstart are set in the bitmap from the start.
  always_comb begin
    for (int p = 0; p < XLATE_PORTS; p++) begin
      bitmap_t bits;
      logic [VL_W-1:0] evl;
      bits = '0;
      evl  = '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        upd_hit[p][e] = upd_valid_r[p] && (upd_tag_r[p] == vcu_tag_t'(e)) && i_valid[e] &&
            !alloc_hit[e];
        bits = bits | ({MAX_ELEMS{upd_tag_r[p] == vcu_tag_t'(e)}} & bitmap_r[e]);
        evl = evl | ({VL_W{upd_tag_r[p] == vcu_tag_t'(e)}} & evl_r[e]);
      end
      upd_frontier[p] = (&bits) ? evl : VL_W'(lowest_zero(bits));
      upd_settled[p]  = upd_fault_valid_r[p] && (&(bits | thermo_ge(upd_fault_elem_r[p])));
    end
  end

  // Select the new settled bit of each entry
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      settled_enable[e] = alloc_hit[e];
      settled_nxt[e] = 1'b0;
      if (!alloc_hit[e]) begin
        for (int p = XLATE_PORTS - 1; p >= 0; p--) begin
          if (upd_hit[p][e]) begin
            settled_enable[e] = 1'b1;
            settled_nxt[e] = upd_settled[p];
          end
        end
      end
    end
  end

  logic settled_gclk;
  logic [NUM_ENTRIES-1:0] settled_update;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      settled_update[e] = settled_enable[e] ? settled_nxt[e] : settled_r[e];
    end
  end

  avc_clock_gate #(
      .FLOPS(NUM_ENTRIES)
  ) u_settled_gate (
      .i_clk    (i_clk),
      .i_enable (!i_rst_n || (|settled_enable)),
      .i_test_en(i_test_en),
      .o_gclk   (settled_gclk)
  );

  always_ff @(posedge settled_gclk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else begin
      settled_r <= settled_update;
    end
  end

  assign o_settled = settled_r;

  // Select the new frontier of each entry
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      frontier_enable[e] = alloc_hit[e];
      frontier_nxt[e] = alloc_frontier;
      if (!alloc_hit[e]) begin
        for (int p = XLATE_PORTS - 1; p >= 0; p--) begin
          if (upd_hit[p][e]) begin
            frontier_enable[e] = 1'b1;
            frontier_nxt[e] = upd_frontier[p];
          end
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_frontier
    logic gclk;
    logic [VL_W-1:0] frontier;

    avc_clock_gate #(
        .FLOPS(VL_W)
    ) u_frontier_gate (
        .i_clk    (i_clk),
        .i_enable (!i_rst_n || frontier_enable[e]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    always_ff @(posedge gclk) begin
      if (!i_rst_n) begin
        frontier <= '0;
      end else begin
        frontier <= frontier_nxt[e];
      end
    end

    assign frontier_r[e] = frontier;

    assign o_frontier[e] = frontier_r[e];
  end

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Error pulses, report and update valids, and the initialization valid
  localparam int UNGATED_FLOPS = 3 + 2 * XLATE_PORTS;

  int unsigned total_flops;
  int unsigned enabled_flops;
  int unsigned entry_total[NUM_ENTRIES];
  int unsigned entry_enabled[NUM_ENTRIES];
  int unsigned port_total[XLATE_PORTS];
  int unsigned port_enabled[XLATE_PORTS];

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_entry_count
    assign entry_total[e] = gen_range[e].u_range_gate.total_flops +
        gen_bitmap[e].u_bitmap_gate.total_flops + gen_fault[e].u_fault_gate.total_flops +
        gen_frontier[e].u_frontier_gate.total_flops;
    assign entry_enabled[e] = gen_range[e].u_range_gate.enabled_flops +
        gen_bitmap[e].u_bitmap_gate.enabled_flops + gen_fault[e].u_fault_gate.enabled_flops +
        gen_frontier[e].u_frontier_gate.enabled_flops;
  end

  for (genvar p = 0; p < XLATE_PORTS; p++) begin : gen_port_count
    assign port_total[p] = gen_report[p].u_report_gate.total_flops +
        gen_report[p].u_cause_gate.total_flops + gen_update[p].u_update_gate.total_flops;
    assign port_enabled[p] = gen_report[p].u_report_gate.enabled_flops +
        gen_report[p].u_cause_gate.enabled_flops + gen_update[p].u_update_gate.enabled_flops;
  end

  always_comb begin
    total_flops = UNGATED_FLOPS + u_init_gate.total_flops + u_cleared_gate.total_flops +
        u_fault_valid_gate.total_flops + u_settled_gate.total_flops;
    enabled_flops = UNGATED_FLOPS + u_init_gate.enabled_flops + u_cleared_gate.enabled_flops +
        u_fault_valid_gate.enabled_flops + u_settled_gate.enabled_flops;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      total_flops += entry_total[e];
      enabled_flops += entry_enabled[e];
    end
    for (int p = 0; p < XLATE_PORTS; p++) begin
      total_flops += port_total[p];
      enabled_flops += port_enabled[p];
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
  initial begin
    a_elems_power_of_two :
    assert (MAX_ELEMS == 2 ** ELEMS_W && MAX_ELEMS >= 2 && MAX_ELEMS <= 2 ** ELEM_W);
  end

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_cleared, o_err_range, o_err_free, o_fault_valid, o_settled}
  ));

  a_one_winner_an_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) XLATE_PORTS != 2 ||
      !(fault_win[0] && fault_win[XLATE_PORTS-1] && rep_tag_r[0] == rep_tag_r[XLATE_PORTS-1]));

  a_update_stages_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(init_hit & report_enable)));

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : gen_entry_assert
    a_frontier_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] |-> !$isunknown(
        o_frontier[e]
    ));

    a_frontier_within_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] |->
        (o_frontier[e] <= evl_r[e]) && (o_frontier[e] >= VL_W'(vstart_r[e]) || o_frontier[e] == evl_r[e]));

    a_frontier_at_evl_is_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] && (o_frontier[e] == evl_r[e])
        |-> o_cleared[e]);

    a_cleared_holds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] && o_cleared[e] && !alloc_hit[e]
        |=> !i_valid[e] || o_cleared[e]);

    a_frontier_grows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] && frontier_enable[e] &&
        !alloc_hit[e] |-> frontier_nxt[e] >= frontier_r[e]);

    a_arith_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] && !mem_r[e] |-> o_cleared[e]);

    a_fault_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] && o_fault_valid[e] |->
        !$isunknown(
        {o_fault_elem[e], o_fault_cause[e]}
    ));

    a_fault_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] && o_fault_valid[e] |->
        (o_fault_elem[e] >= VL_W'(vstart_r[e])) && (o_fault_elem[e] < evl_r[e]));

    a_fault_only_lowers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fault_write[e] && fault_valid_r[e] |->
        (fault_from_last[e] ? rep_lo_r[XLATE_PORTS-1] : rep_lo_r[0]) < fault_elem_r[e]);

    a_cleared_without_fault :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] |-> !(o_cleared[e] && o_fault_valid[e]));

    a_settled_needs_fault :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_settled[e] |-> o_fault_valid[e]);

    a_settled_holds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[e] && o_settled[e] && !alloc_hit[e]
        |=> !i_valid[e] || o_settled[e]);

    a_settle_sees_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_hit[0][e] |->
        (upd_fault_valid_r[0] == fault_valid_r[e]) &&
        (!fault_valid_r[e] || upd_fault_elem_r[0] == fault_elem_r[e]));
  end

  // Protocol errors from the load-store unit
  a_xlate_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|xlate_err_free));

  a_xlate_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|xlate_err_range));
`endif

endmodule
