// Report and access unit testbench

module tb_mau_report;
  import avc_pkg::*;
  import avc_mau_pkg::*;

  `include "tb_mau_report_model.svh"

  localparam int MAX_PRINTED = 20;
  localparam int STALL_LIMIT = 3000;
  localparam longint unsigned WINDOW_BASE = 64'h0000_0040_0001_0000;
  localparam int WINDOW_PAGES = 24;

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   test_en = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Translation side
  logic queue_push;
  piece_t queue_piece;
  lookup_id_t queue_slot;
  logic queue_ready;
  slot_state_t slot[NUM_LOOKUPS];

  // Records side
  mau_record_t rec[NUM_RECORDS];
  rec_state_t rec_state[NUM_RECORDS];
  logic [NUM_RECORDS-1:0] rec_kill_now;
  logic [NUM_RECORDS-1:0] rec_stop_now;
  logic [NUM_RECORDS-1:0] xlate_rec_busy;

  // Between the units
  logic [PIECE_DEPTH-1:0] report_owed;
  logic [PIECE_DEPTH-1:0] entry_valid;
  piece_t entry_piece[PIECE_DEPTH];
  lookup_id_t entry_slot[PIECE_DEPTH];
  piece_idx_t head;
  logic push;
  piece_idx_t push_index;
  logic piece_pop;
  lookup_id_t pop_slot;
  logic pop_lookup;
  logic [NUM_RECORDS-1:0] access_rec_busy;

  // Ports
  logic mem_valid;
  mem_access_t mem;
  logic mem_ready;
  logic err_handshake;
  logic [XLATE_PORTS-1:0] xlate_valid;
  xlate_t [XLATE_PORTS-1:0] xlate;

  avc_mau_access u_access (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_test_en        (test_en),
      .i_queue_push     (queue_push),
      .i_queue_piece    (queue_piece),
      .i_queue_slot     (queue_slot),
      .o_queue_ready    (queue_ready),
      .i_slot           (slot),
      .i_rec            (rec),
      .i_rec_state      (rec_state),
      .i_rec_kill_now   (rec_kill_now),
      .i_rec_stop_now   (rec_stop_now),
      .i_xlate_rec_busy (xlate_rec_busy),
      .i_report_owed    (report_owed),
      .o_entry_valid    (entry_valid),
      .o_entry_piece    (entry_piece),
      .o_entry_slot     (entry_slot),
      .o_head           (head),
      .o_push           (push),
      .o_push_index     (push_index),
      .o_piece_pop      (piece_pop),
      .o_pop_slot       (pop_slot),
      .o_pop_lookup     (pop_lookup),
      .o_access_rec_busy(access_rec_busy),
      .o_mem_valid      (mem_valid),
      .o_mem            (mem),
      .i_mem_ready      (mem_ready),
      .o_err_handshake  (err_handshake)
  );

  avc_mau_report dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_test_en     (test_en),
      .i_entry_valid (entry_valid),
      .i_entry_piece (entry_piece),
      .i_entry_slot  (entry_slot),
      .i_head        (head),
      .i_push        (push),
      .i_push_index  (push_index),
      .i_pop         (piece_pop),
      .i_slot        (slot),
      .i_rec         (rec),
      .i_rec_state   (rec_state),
      .i_rec_kill_now(rec_kill_now),
      .i_rec_stop_now(rec_stop_now),
      .o_report_owed (report_owed),
      .o_xlate_valid (xlate_valid),
      .o_xlate       (xlate)
  );

  // Stimulus knobs in percent
  int p_alloc = 30;
  int p_store = 40;
  int p_masked = 30;
  int p_vstart = 15;
  int p_misaligned = 0;
  int p_fault = 0;
  int p_push = 90;
  int p_ready = 80;
  int p_release = 50;
  int p_long = 20;
  int hit_latency = 1;
  int miss_latency = 12;
  int p_miss = 30;
  int max_evl = 48;
  int p_near_end = 25;
  int trap_delay = 4;
  int p_wide = 0;
  int p_restop = 0;
  int p_kill_issue = 0;
  int p_three = 0;
  int p_segment = 33;
  bit only_unit = 0;

  // Stimulus knobs per thousand cycles
  int p_kill = 0;
  int p_interrupt = 0;
  int p_reset = 0;
  int p_bad_ready = 0;

  // Run length
  int target_records = 200;
  bit check_latency = 0;
  bit check_stream = 0;
  longint first_access = -1;
  longint last_access = -1;

  // Checker state
  mau_page_map pages;
  mau_record_model record[NUM_RECORDS];
  int free_wait[NUM_RECORDS];
  int order[$];
  int errors = 0;
  int seq = 0;
  int finished = 0;
  int last_access_seq = -1;
  longint last_progress = 0;
  int reports_seen = 0;
  int accesses_seen = 0;
  int kills = 0;
  int interrupts = 0;
  int traps = 0;
  int resets = 0;
  int merged = 0;
  int handshake_errors = 0;
  int late_reports = 0;
  int latency_checks = 0;
  bit expect_handshake_err = 0;

  // Lookup slots as translation holds them
  bit slot_busy[NUM_LOOKUPS];
  int slot_rec[NUM_LOOKUPS];
  int slot_seq[NUM_LOOKUPS];
  bit [VPN_W-1:0] slot_vpn[NUM_LOOKUPS];
  longint slot_answer[NUM_LOOKUPS];
  longint slot_done_cycle[NUM_LOOKUPS];
  int slot_uses[NUM_LOOKUPS];

  // Trap events waiting for their delay
  longint trap_at[NUM_RECORDS];

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_PRINTED) $error("cycle %0d: %s", cycle, msg);
    else if (errors == MAX_PRINTED + 1) $display("further mismatches are counted only");
  endfunction

  // Pick the knobs of a test
  function automatic void configure(string name);
    case (name)
      "smoke": begin
        p_store = 0;
        p_masked = 0;
        p_vstart = 0;
        target_records = 40;
        only_unit = 1;
      end
      "random": begin
        p_misaligned = 3;
        p_fault = 4;
        p_kill = 4;
        p_interrupt = 3;
      end
      "faults": begin
        p_misaligned = 6;
        p_fault = 15;
        p_miss = 60;
        miss_latency = 20;
      end
      "segments": begin
        p_fault = 12;
        p_miss = 70;
        miss_latency = 25;
        max_evl = 24;
      end
      "straddle", "straddle_gaps": begin
        p_fault = 30;
        p_miss = 50;
        miss_latency = 30;
        p_near_end = 100;
        p_segment = 100;
        p_masked = 50;
        max_evl = 12;
        p_long = 0;
        trap_delay = 60;
        p_wide = 50;
        if (name == "straddle_gaps") begin
          p_push = 35;
          hit_latency = 2;
        end
      end
      "three_piece": begin
        p_three = 100;
        p_miss = 0;
        p_push = 25;
        trap_delay = 80;
        target_records = 60;
      end
      "stream": begin
        p_store = 0;
        p_masked = 0;
        p_vstart = 0;
        p_push = 100;
        p_ready = 100;
        p_miss = 0;
        p_alloc = 100;
        p_long = 100;
        only_unit = 1;
        target_records = 30;
        check_stream = 1;
      end
      "kills": begin
        p_restop = 30;
        p_kill_issue = 10;
        p_fault = 4;
        p_kill = 15;
        p_interrupt = 10;
        p_ready = 50;
      end
      "backpressure": begin
        p_fault   = 3;
        p_ready   = 15;
        p_release = 10;
      end
      "reset_traffic": begin
        p_fault = 4;
        p_kill  = 4;
        p_reset = 2;
      end
      "latency": begin
        p_alloc = 8;
        p_store = 0;
        p_miss = 20;
        p_push = 30;
        p_ready = 100;
        target_records = 60;
        check_latency = 1;
      end
      "handshake": begin
        p_fault = 2;
        p_bad_ready = 50;
        target_records = 80;
      end
      default: begin
        $fatal(1, "unknown test %s", name);
      end
    endcase
  endfunction

  // Draw a new instruction record
  function automatic mau_record_model new_record(int index);
    mau_record_model m;
    int pick;
    int nf;
    int n;
    logic [NUM_ENTRIES-1:0] used;
    m = new();
    m.index = index;
    m.seq = seq++;
    m.rec = '0;
    used = '0;
    for (int r = 0; r < NUM_RECORDS; r++) if (record[r] != null) used[record[r].rec.tag] = 1'b1;
    for (int t = 0; t < NUM_ENTRIES; t++) begin
      if (!used[(m.seq+t)%NUM_ENTRIES]) begin
        m.rec.tag = vcu_tag_t'((m.seq + t) % NUM_ENTRIES);
        break;
      end
    end
    m.rec.store = $urandom_range(99) < p_store;
    pick = $urandom_range(99);
    if (only_unit || pick < 35) m.rec.mem_mode = MEM_UNIT;
    else if (pick < 45) m.rec.mem_mode = MEM_FOF;
    else if (pick < 50) m.rec.mem_mode = MEM_WHOLE;
    else if (pick < 70) m.rec.mem_mode = MEM_STRIDED;
    else m.rec.mem_mode = MEM_INDEXED;
    m.rec.eew = eew_e'($urandom_range(3));
    nf = 1;
    if (!only_unit && m.rec.mem_mode != MEM_WHOLE && $urandom_range(99) < p_segment)
      nf = $urandom_range(8, 2);
    if (nf > 1 && $urandom_range(99) < p_wide) begin
      m.rec.eew = EEW_64;
      nf = $urandom_range(8, 5);
    end
    m.rec.nf_m1 = FIELD_W'(nf - 1);
    m.elem_bytes = 1 << int'(m.rec.eew);
    m.seg_bytes = nf * m.elem_bytes;
    n = $urandom_range(99) < p_long ? $urandom_range(256, 1) : $urandom_range(max_evl, 1);
    m.rec.evl = VL_W'(n);
    if ($urandom_range(99) < p_vstart) m.rec.vstart = VSTART_W'($urandom_range(n - 1));
    m.rec.masked = $urandom_range(99) < p_masked;
    m.active = new[n];
    for (int e = 0; e < n; e++) m.active[e] = !m.rec.masked || ($urandom_range(3) != 0);
    return m;
  endfunction

  // Lay out the element addresses for the mode
  function automatic void place(mau_record_model m);
    longint unsigned base;
    longint signed stride;
    int n;
    int pick;
    n = m.evl();
    m.addr = new[n];
    base = WINDOW_BASE + longint'($urandom_range(WINDOW_PAGES * 4096 - 1));
    base = base & ~longint'(m.elem_bytes - 1);
    if ($urandom_range(99) < p_near_end)
      base = (base | 64'hfff) - longint'($urandom_range(3 * m.seg_bytes));
    base = base & ~longint'(m.elem_bytes - 1);
    case (m.rec.mem_mode)
      MEM_STRIDED: begin
        pick = $urandom_range(9);
        if (pick == 0) stride = 0;
        else if (pick < 3) stride = -longint'($urandom_range(8, 1) * m.seg_bytes);
        else stride = longint'($urandom_range(16, 1) * m.elem_bytes) + longint'(m.seg_bytes);
        if ($urandom_range(99) < p_misaligned) stride = stride + 1;
        m.rec.stride = stride;
        for (int e = 0; e < n; e++) m.addr[e] = base + longint'(e - m.vstart()) * stride;
        m.rec.start = base;
      end
      MEM_INDEXED: begin
        for (int e = 0; e < n; e++) begin
          longint unsigned offset;
          offset = longint'($urandom_range(WINDOW_PAGES * 4096 - 1)) & ~longint'(m.elem_bytes - 1);
          if ($urandom_range(99) < p_misaligned) offset = offset | 1;
          m.addr[e] = WINDOW_BASE + offset;
        end
        m.rec.start = WINDOW_BASE;
      end
      default: begin
        for (int e = 0; e < n; e++) begin
          m.addr[e] = base + longint'((e - m.vstart()) * m.seg_bytes);
        end
        m.rec.start = base;
      end
    endcase
  endfunction

  // Lay a segment of 64 bytes across a faulting page and the clear page above it
  // Segment 0 then takes three pieces, and only the first of them faults. Each record gets two
  // pages of its own, so the page map of other records stays as it was.
  function automatic void place_three(mau_record_model m);
    longint unsigned upper;
    bit [VPN_W-1:0] vpn;
    m.rec.mem_mode = MEM_UNIT;
    m.rec.eew = EEW_64;
    m.rec.nf_m1 = FIELD_W'(7);
    m.rec.vstart = '0;
    m.rec.evl = VL_W'($urandom_range(3, 1));
    m.rec.masked = 1'b0;
    m.elem_bytes = 8;
    m.seg_bytes = 64;
    m.active = new[m.evl()];
    m.addr = new[m.evl()];
    foreach (m.active[e]) m.active[e] = 1;
    upper = WINDOW_BASE + longint'(WINDOW_PAGES + 2 * m.seq + 1) * 4096;
    m.rec.start = upper - 8;
    foreach (m.addr[e]) m.addr[e] = m.rec.start + longint'(e * 64);
    vpn = upper[VA_W-1:PAGE_W];
    pages.touch(vpn - 1);
    pages.touch(vpn);
    pages.fault[vpn-1] = 1;
    pages.fault[vpn]   = 0;
  endfunction

  // Find the record that owns a report's tag
  function automatic int record_of_tag(vcu_tag_t tag);
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (record[r] != null && rec_state[r].valid && record[r].rec.tag == tag) return r;
    end
    return -1;
  endfunction

  // Find the piece that completes an element
  function automatic int piece_of(mau_record_model m, int element, bit fault);
    foreach (m.pieces[p]) begin
      if (fault && (m.pieces[p].faulting || m.pieces[p].piece.misaligned)
          && int'(m.pieces[p].piece.fault_elem) == element)
        return p;
      if (!fault && m.pieces[p].piece.completes && int'(m.pieces[p].piece.elem_lo) <= element
          && int'(m.pieces[p].piece.elem_hi) >= element)
        return p;
    end
    return -1;
  endfunction

  // Check one translation report
  function automatic void check_report(int port, xlate_t report);
    int r;
    mau_record_model m;
    r = record_of_tag(report.tag);
    reports_seen++;
    last_progress = cycle;
    if (r < 0) begin
      fail($sformatf("report on port %0d for tag %0d, which no record holds", port, report.tag));
      return;
    end
    m = record[r];
    m.reports++;
    if (m.killed) fail($sformatf("report for killed record %0d (tag %0d)", r, report.tag));
    if (m.retired && cycle >= m.retire_cycle)
      fail($sformatf("report for retired record %0d (tag %0d)", r, report.tag));
    if (m.stop_cycle >= 0 && cycle >= m.stop_cycle)
      fail(
          $sformatf(
          "report for record %0d (tag %0d) after its stop in cycle %0d", r, report.tag, m.stop_cycle
          ));
    if (int'(report.lo) < m.vstart() || int'(report.lo) >= m.evl()
        || (!report.fault && (int'(report.hi) < int'(report.lo) || int'(report.hi) >= m.evl()))) begin
      fail($sformatf(
           "report [%0d, %0d] outside [%0d, %0d) of tag %0d",
           report.lo,
           report.hi,
           m.vstart(),
           m.evl(),
           report.tag
           ));
      return;
    end
    if (report.fault) begin
      int e;
      e = int'(report.lo);
      if (m.reported[e]) fail($sformatf("tag %0d element %0d reported twice", report.tag, e));
      m.reported[e] = 1;
      if (!m.elem_fault[e])
        fail($sformatf("tag %0d element %0d reported faulting, which has no fault", report.tag, e));
      else if (report.cause != m.elem_cause[e] || report.tval != m.elem_tval[e])
        fail($sformatf(
             "tag %0d element %0d fault cause %0d tval %h, expected %0d %h",
             report.tag,
             e,
             report.cause,
             report.tval,
             m.elem_cause[e],
             m.elem_tval[e]
             ));
      note_latency(m, piece_of(m, e, 1));
    end else begin
      if (report.hi != report.lo && piece_of(
              m, int'(report.lo), 0
          ) != piece_of(
              m, int'(report.hi), 0
          ))
        merged++;
      for (int e = int'(report.lo); e <= int'(report.hi); e++) begin
        if (m.reported[e]) fail($sformatf("tag %0d element %0d reported twice", report.tag, e));
        if (m.elem_fault[e])
          fail($sformatf(
               "tag %0d element %0d reported cleared, expected cause %0d",
               report.tag,
               e,
               m.elem_cause[e]
               ));
        m.reported[e] = 1;
        m.cleared[e]  = 1;
      end
      note_latency(m, piece_of(m, int'(report.lo), 0));
    end
  endfunction

  // Measure a report against the cycle its piece became known
  // A piece known at push is reported two cycles later, and one made known by an answer in the
  // cycle after the answer shows in its slot, while at most two reports are due.
  int due_now;
  int due_history[64];

  function automatic void note_latency(mau_record_model m, int p);
    mau_piece mp;
    longint known;
    int busiest;
    if (!check_latency || p < 0) return;
    mp = m.pieces[p];
    if (mp.piece.chain) return;
    known = mp.push_cycle + 1;
    if (mp.slot >= 0 && slot_done_cycle[mp.slot] > known) known = slot_done_cycle[mp.slot];
    latency_checks++;
    busiest = 0;
    for (longint c = known; c < cycle && c > cycle - 64; c++) begin
      if (due_history[c%64] > busiest) busiest = due_history[c%64];
    end
    if (cycle > known + 1 && busiest <= XLATE_PORTS) begin
      late_reports++;
      fail($sformatf(
           "tag %0d piece %0d reported in cycle %0d, known in cycle %0d, %0d due",
           m.rec.tag,
           p,
           cycle,
           known,
           busiest
           ));
    end
  endfunction

  // Check one access
  function automatic void check_access(mem_access_t access);
    int r;
    mau_record_model m;
    int p;
    bit stop_known;
    bit [BLOCK_BYTES-1:0] expected;
    accesses_seen++;
    last_progress = cycle;
    if (first_access < 0) first_access = cycle;
    last_access = cycle;
    r = int'(access.rec);
    m = record[r];
    if (m == null || !rec_state[r].valid) begin
      fail($sformatf("access for record %0d, which is free", r));
      return;
    end
    m.accesses++;
    if (m.killed) fail($sformatf("access for killed record %0d", r));
    if (access.tag != m.rec.tag)
      fail($sformatf("access tag %0d, record tag %0d", access.tag, m.rec.tag));
    if (m.seq < last_access_seq)
      fail($sformatf("access of record sequence %0d after one of %0d", m.seq, last_access_seq));
    last_access_seq = m.seq;
    stop_known = rec_state[r].stop_valid;

    // Find the next piece, every skipped one being one that may be left out
    p = m.issue_next;
    while (p < m.pieces.size()) begin
      mau_piece mp;
      mp = m.pieces[p];
      if (mp.piece.lookup && !mp.piece.misaligned
          && access.paddr == {pages.ppn[mp.vpn], mp.piece.block[PAGE_W-BLOCK_W-1:0], BLOCK_W'(0)})
        break;
      if (!m.may_skip(p, stop_known))
        fail($sformatf(
             "record %0d piece %0d (block %h) left out before an access at %h",
             r,
             p,
             mp.piece.block,
             access.paddr
             ));
      p++;
    end
    if (p >= m.pieces.size()) begin
      fail($sformatf("access at %h matches no later piece of record %0d", access.paddr, r));
      return;
    end
    m.issue_next = p + 1;
    if (m.first_fault_piece >= 0 && p >= m.first_fault_piece)
      fail($sformatf(
           "record %0d piece %0d issued at or after its first faulting piece %0d",
           r,
           p,
           m.first_fault_piece
           ));
    expected = stop_known ? m.bytes_below(m.pieces[p], m.stop) : m.pieces[p].piece.bytes;
    if (access.bytes != expected)
      fail($sformatf(
           "record %0d piece %0d bytes %h, expected %h (stop %0d known %0b)",
           r,
           p,
           access.bytes,
           expected,
           m.stop,
           stop_known
           ));
    if (access.store != m.rec.store || access.elem != m.pieces[p].piece.fault_elem
        || access.field != m.pieces[p].piece.field || access.last != m.pieces[p].piece.last)
      fail($sformatf("record %0d piece %0d access fields differ", r, p));
    if (access.store) begin
      for (int b = 0; b < BLOCK_BYTES; b++) begin
        if (access.bytes[b] && m.pieces[p].byte_elem[b] >= int'(rec_state[r].release_limit))
          fail($sformatf(
               "store byte %0d of element %0d at or above release limit %0d",
               b,
               m.pieces[p].byte_elem[b],
               rec_state[r].release_limit
               ));
      end
    end
  endfunction

  // Check a record as it leaves
  function automatic void check_finished(int r);
    mau_record_model m;
    int limit;
    m = record[r];
    finished++;
    if (m.killed || m.interrupted) return;
    limit = m.first_fault < m.evl() ? m.first_fault : m.evl();
    for (int e = m.vstart(); e < limit; e++) begin
      if (!m.cleared[e]) begin
        fail($sformatf(
             "tag %0d element %0d never reported (vstart %0d evl %0d fault %0d)",
             m.rec.tag,
             e,
             m.vstart(),
             m.evl(),
             m.first_fault
             ));
        break;
      end
    end
    if (m.first_fault < m.evl() && (!m.reported[m.first_fault] || m.cleared[m.first_fault]))
      fail($sformatf("tag %0d fault at element %0d never reported", m.rec.tag, m.first_fault));
    for (int p = m.issue_next; p < m.pieces.size(); p++) begin
      if (!m.may_skip(p, m.trapped)) begin
        fail($sformatf("record %0d (tag %0d) piece %0d never issued", r, m.rec.tag, p));
        break;
      end
    end
  endfunction

  // Stimulus state
  int walk_piece[NUM_RECORDS];
  bit walk_done [NUM_RECORDS];

  task automatic clear_all();
    for (int r = 0; r < NUM_RECORDS; r++) begin
      record[r] = null;
      free_wait[r] = 0;
      walk_piece[r] = 0;
      walk_done[r] = 0;
      trap_at[r] = -1;
      rec[r] = '0;
      rec_state[r] = '0;
    end
    order.delete();
    for (int s = 0; s < NUM_LOOKUPS; s++) begin
      slot_busy[s] = 0;
      slot_uses[s] = 0;
      slot_done_cycle[s] = 0;
      slot[s] = '0;
    end
    queue_push = 1'b0;
    queue_piece = '0;
    queue_slot = '0;
    rec_kill_now = '0;
    rec_stop_now = '0;
    xlate_rec_busy = '0;
    mem_ready = 1'b0;
    last_access_seq = -1;
  endtask

  // Observe the cycle that is ending
  task automatic observe();
    due_now = 0;
    for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
      if (report_owed[entry] && (!entry_piece[entry].lookup || slot[entry_slot[entry]].done))
        due_now++;
    end
    due_history[cycle%64] = due_now;

    // Accepted push
    if (queue_push && queue_ready) begin
      int r;
      mau_piece mp;
      r = int'(queue_piece.rec);
      mp = record[r].pieces[walk_piece[r]];
      mp.push_cycle = cycle;
      if (mp.slot >= 0) slot_uses[mp.slot]++;
      walk_piece[r]++;
      record[r].pushed++;
      last_progress = cycle;
    end

    for (int port = 0; port < XLATE_PORTS; port++) begin
      if (xlate_valid[port]) check_report(port, xlate[port]);
    end

    if (mem_valid && mem_ready) check_access(mem);

    // Handshake error one cycle after a ready without an access
    if (err_handshake !== expect_handshake_err)
      fail($sformatf("o_err_handshake=%b, expected %0b", err_handshake, expect_handshake_err));
    expect_handshake_err = mem_ready && !mem_valid;
    if (expect_handshake_err) handshake_errors++;

    if (piece_pop && pop_lookup) begin
      if (!slot_busy[pop_slot] || slot_uses[pop_slot] == 0)
        fail($sformatf("pop of slot %0d, which no piece uses", pop_slot));
      else slot_uses[pop_slot]--;
    end

    // Notices of this cycle
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (rec_kill_now[r]) begin
        record[r].killed = 1;
        if (mem_valid && mem.rec == rec_idx_t'(r))
          fail($sformatf("access for record %0d in its kill cycle", r));
      end
      if (rec_stop_now[r] && mem_valid && mem.rec == rec_idx_t'(r))
        fail($sformatf("access for record %0d in its stop cycle", r));
    end
  endtask

  // Find a slot for a piece, or -1 when every slot is taken
  function automatic int find_slot(int r, bit [VPN_W-1:0] vpn);
    for (int s = 0; s < NUM_LOOKUPS; s++) begin
      if (slot_busy[s] && slot_rec[s] == r && slot_seq[s] == record[r].seq && slot_vpn[s] == vpn)
        return s;
    end
    for (int s = 0; s < NUM_LOOKUPS; s++) begin
      if (!slot_busy[s]) begin
        slot_busy[s] = 1;
        slot_rec[s] = r;
        slot_seq[s] = record[r].seq;
        slot_vpn[s] = vpn;
        slot_uses[s] = 0;
        slot_answer[s] = cycle + 1 +
            (($urandom_range(99) < p_miss) ? $urandom_range(miss_latency, 2) : hit_latency - 1);
        slot[s] = '0;
        return s;
      end
    end
    return -1;
  endfunction

  // Plan the inputs of the next cycle
  task automatic plan();
    logic [NUM_RECORDS-1:0] kill_next;
    logic [NUM_RECORDS-1:0] stop_next;
    int stop_value[NUM_RECORDS];

    // Apply the notices to the record state
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (rec_kill_now[r]) rec_state[r].dead = 1'b1;
      if (rec_stop_now[r]) begin
        if (rec_state[r].stop_valid && VL_W'(record[r].stop) > rec_state[r].stop)
          fail("testbench raised a stop");
        rec_state[r].stop_valid = 1'b1;
        rec_state[r].stop = VL_W'(record[r].stop);
        rec_state[r].report_cut = 1'b1;
        if (record[r].rec.store && VL_W'(record[r].stop) < rec_state[r].release_limit)
          fail("testbench stopped a store below its release limit");
      end
    end

    // Answer lookups and free idle slots
    for (int s = 0; s < NUM_LOOKUPS; s++) begin
      if (!slot_busy[s]) continue;
      if (!slot[s].done && cycle + 1 >= slot_answer[s]) begin
        pages.touch(slot_vpn[s]);
        slot[s].done = 1'b1;
        slot[s].fault = pages.fault[slot_vpn[s]];
        slot[s].access = pages.access[slot_vpn[s]];
        slot[s].ppn = pages.ppn[slot_vpn[s]];
        slot_done_cycle[s] = cycle + 1;
      end else if (slot[s].done && slot_uses[s] == 0) begin
        slot_busy[s] = 0;
      end
    end
    for (int r = 0; r < NUM_RECORDS; r++) begin
      xlate_rec_busy[r] = 1'b0;
      for (int s = 0; s < NUM_LOOKUPS; s++) begin
        if (slot_busy[s] && slot_rec[s] == r) xlate_rec_busy[r] = 1'b1;
      end
    end

    // Release store elements up to the frontier
    for (int r = 0; r < NUM_RECORDS; r++) begin
      mau_record_model m;
      int limit;
      m = record[r];
      if (m == null || !m.rec.store || m.killed || $urandom_range(99) >= p_release) continue;
      limit = m.frontier();
      if (m.stop_cycle >= 0 && m.stop < limit) limit = m.stop;
      if (limit > m.release_limit) begin
        m.release_limit = limit;
        rec_state[r].release_limit = VL_W'(limit);
      end
    end

    // Free drained records and start new ones
    for (int r = 0; r < NUM_RECORDS; r++) begin
      mau_record_model m;
      m = record[r];
      if (m != null && walk_done[r] && rec_state[r].walk_done && !access_rec_busy[r]
          && !xlate_rec_busy[r] && !rec_kill_now[r] && !rec_stop_now[r]) begin
        bit slots_left;
        slots_left = 0;
        for (int s = 0; s < NUM_LOOKUPS; s++) if (slot_busy[s] && slot_rec[s] == r) slots_left = 1;
        if (!slots_left) begin
          check_finished(r);
          record[r] = null;
          rec_state[r] = '0;
          free_wait[r] = $urandom_range(3, 1);
          foreach (order[i])
          if (order[i] == r) begin
            order.delete(i);
            break;
          end
        end
      end
    end
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (record[r] == null && free_wait[r] > 0) free_wait[r]--;
      else if (record[r] == null && seq < target_records && $urandom_range(99) < p_alloc) begin
        mau_record_model m;
        m = new_record(r);
        if ($urandom_range(99) < p_three) place_three(m);
        else place(m);
        m.build(pages);
        m.stop_cycle = -1;
        m.release_limit = m.vstart();
        record[r] = m;
        rec[r] = m.rec;
        rec_state[r] = '0;
        rec_state[r].valid = 1'b1;
        rec_state[r].release_limit = VL_W'(m.vstart());
        walk_piece[r] = 0;
        walk_done[r] = 0;
        trap_at[r] = -1;
        order.push_back(r);
        break;
      end
    end

    // Walk the oldest record that has pieces left
    queue_push = 1'b0;
    foreach (order[i]) begin
      int r;
      mau_record_model m;
      r = order[i];
      m = record[r];
      if (walk_done[r]) continue;
      if (m.killed || m.stop_cycle >= 0 || walk_piece[r] >= m.pieces.size()) begin
        walk_done[r] = 1;
        rec_state[r].walk_done = 1'b1;
        continue;
      end
      if (queue_ready && $urandom_range(99) < p_push) begin
        mau_piece mp;
        int s;
        mp = m.pieces[walk_piece[r]];
        s  = 0;
        if (mp.piece.lookup) s = find_slot(r, mp.vpn);
        if (s >= 0) begin
          mp.slot = mp.piece.lookup ? s : -1;
          queue_push = 1'b1;
          queue_piece = mp.piece;
          queue_slot = lookup_id_t'(s);
        end
      end
      break;
    end

    // Retire records that the VCU would let go
    // A record retires once every element below its stop or evl has cleared and, for a store,
    // has been released. Its remaining store pieces still issue.
    for (int r = 0; r < NUM_RECORDS; r++) begin
      mau_record_model m;
      int limit;
      m = record[r];
      if (m == null || m.killed || m.retired || rec_kill_now[r] || rec_stop_now[r]) continue;
      limit = (m.stop_cycle >= 0) ? m.stop : m.evl();
      if (m.stop_cycle >= 0 && m.stop_cycle > cycle) continue;
      if (m.frontier() < limit || (m.rec.store && m.release_limit < limit)) continue;
      if ($urandom_range(99) < 20) begin
        m.retired = 1;
        m.retire_cycle = cycle + 1;
        rec_state[r].retired = 1'b1;
      end
    end

    // Draw kills, interrupts and trap events
    kill_next = '0;
    stop_next = '0;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      mau_record_model m;
      m = record[r];
      stop_value[r] = 0;
      if (m != null && m.interrupted && !m.killed && !m.retired && !rec_stop_now[r] && m.stop_cycle >= 0
          && m.stop_cycle < cycle && !m.restopped && $urandom_range(
              999
          ) < p_restop) begin
        // Lower an interrupt stop once, as a second stop may
        int lowest;
        lowest = m.rec.store ? m.release_limit : m.vstart();
        m.restopped = 1;
        if (m.stop > lowest) begin
          m.stop = $urandom_range(m.stop - 1, lowest);
          stop_next[r] = 1'b1;
          interrupts++;
        end
        continue;
      end
      if (m == null || m.killed || m.retired || m.stop_cycle >= 0 || rec_kill_now[r]) continue;
      // Aim some kills at the cycle in which the record's next piece is decided
      if ((($urandom_range(
              999
          ) < p_kill) || (u_access.pending && u_access.rec == rec_idx_t'(r) && $urandom_range(
              99
          ) < p_kill_issue)) && (!m.rec.store || m.release_limit == m.vstart())) begin
        kill_next[r] = 1'b1;
        kills++;
      end else if ($urandom_range(999) < p_interrupt) begin
        int top;
        top = m.rec.store ? m.release_limit : m.frontier();
        m.stop = m.rec.store ? m.release_limit : $urandom_range(top, m.vstart());
        m.interrupted = 1;
        stop_next[r] = 1'b1;
        interrupts++;
      end else if (m.first_fault < m.evl() && m.reported[m.first_fault] && !m.cleared[m.first_fault]
                   && m.frontier() == m.first_fault) begin
        if (trap_at[r] < 0) trap_at[r] = cycle + $urandom_range(trap_delay, 1);
        if (cycle >= trap_at[r]) begin
          m.stop = m.first_fault;
          m.trapped = 1;
          stop_next[r] = 1'b1;
          traps++;
        end
      end
      if (stop_next[r] && m.stop_cycle < 0) m.stop_cycle = cycle + 1;
    end
    rec_kill_now = kill_next;
    rec_stop_now = stop_next;
  endtask

  // Run the cycles
  string test_name;
  int reset_left = 0;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    configure(test_name);
    pages = new(p_fault);
    $display("test %s: %0d records", test_name, target_records);
    if (p_bad_ready > 0) $assertoff(0, tb_mau_report.u_access.a_mem_handshake);
    clear_all();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    last_progress = cycle;

    forever begin
      @(negedge clk);
      if (rst_n) observe();
      if (finished >= target_records && order.size() == 0) break;
      if (cycle - last_progress > STALL_LIMIT) begin
        fail($sformatf("no progress for %0d cycles with %0d records open", STALL_LIMIT, order.size()
             ));
        break;
      end

      @(posedge clk);
      #1;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
        continue;
      end
      if (p_reset > 0 && $urandom_range(999) < p_reset) begin
        // Drop everything in flight, as the rest of the block would
        resets++;
        rst_n = 1'b0;
        reset_left = $urandom_range(3, 1);
        for (int r = 0; r < NUM_RECORDS; r++) if (record[r] != null) finished++;
        clear_all();
        expect_handshake_err = 0;
        last_progress = cycle;
        continue;
      end
      plan();
      #1;
      mem_ready = 1'b0;
      if (mem_valid && $urandom_range(99) < p_ready) mem_ready = 1'b1;
      if (!mem_valid && $urandom_range(999) < p_bad_ready) mem_ready = 1'b1;
    end

    $display(
        "records %0d, reports %0d (%0d merged), accesses %0d, kills %0d, interrupts %0d, traps %0d",
        finished, reports_seen, merged, accesses_seen, kills, interrupts, traps);
    $display("resets %0d, handshake errors %0d, latency checks %0d", resets, handshake_errors,
             latency_checks);
    if (check_latency && latency_checks == 0) fail("the latency test measured nothing");

    // One access a cycle while every piece hits and the port is ready
    if (check_stream) begin
      longint span;
      span = last_access - first_access + 1;
      $display("stream: %0d accesses in %0d cycles", accesses_seen, span);
      if (accesses_seen * 100 < span * 95) fail("streaming fell below 95 accesses in 100 cycles");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d mismatches", errors);
    $finish;
  end

endmodule
