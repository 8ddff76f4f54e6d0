// Memory address unit scoreboard

typedef class mau_vcu_model;

class mau_scoreboard;
  mau_vcu_model vcu;
  mau_page_map map;
  int cycle;
  int errors;
  int max_errors = 20;
  int max_printed = 30;
  string first_failure;
  bit stop_requested;

  // Counts
  int reports;
  int fault_reports;
  int elements;
  int accesses;
  int store_accesses;
  int trimmed_accesses;
  int window_reports;
  int resets;

  // Kill cutoff figures
  int kill_report_late = -1;

  function new(mau_page_map map);
    this.map = map;
  endfunction

  function void fail(string msg);
    errors++;
    if (first_failure == "") first_failure = $sformatf("cycle %0d: %s", cycle, msg);
    if (errors <= max_printed) $error("cycle %0d: %s", cycle, msg);
    if (errors >= max_errors) stop_requested = 1'b1;
  endfunction

  function void check(bit cond, string msg);
    if (!cond) fail(msg);
  endfunction

  function string counts();
    return $sformatf("instructions %0d reports %0d (faults %0d, elements %0d) accesses %0d (stores %0d, trimmed %0d) drain-window reports %0d resets %0d",
                     vcu.all_ops.size(), reports, fault_reports, elements, accesses, store_accesses,
                     trimmed_accesses, window_reports, resets);
  endfunction

  // One translation report
  function void report(xlate_t x);
    bit window;
    mau_op op;
    string what;
    reports++;
    if ($isunknown({x.tag, x.fault, x.lo}) || (x.fault ? $isunknown({x.cause, x.tval}) : $isunknown(x.hi))) begin
      fail("translation report with unknown bits");
      return;
    end
    what = x.fault ? $sformatf("fault at %0d cause %0d tval %h", x.lo, x.cause, x.tval) :
        $sformatf("clear [%0d, %0d]", x.lo, x.hi);
    op = vcu.owner(x.tag, cycle, window);
    if (op == null) begin
      fail($sformatf("report %s for tag %0d, which has no entry and no open drain window", what, x.tag));
      return;
    end
    if (window) begin
      window_reports++;
      kill_report_late = max2(kill_report_late, cycle - op.kill_cycle);
      if (cycle - op.kill_cycle > 2)
        fail($sformatf("report %s for killed %s %0d cycles after the broadcast, later than 2", what, op.name(),
                       cycle - op.kill_cycle));
    end
    if (!op.accepted || op.intake_cycle >= cycle) begin
      fail($sformatf("report %s for %s before the intake took it", what, op.name()));
      return;
    end
    if (op.stopped && cycle > op.stop_cycle) begin
      fail($sformatf("report %s for %s after its %s at %0d in cycle %0d", what, op.name(), op.stop_kind.name(),
                     op.stop, op.stop_cycle));
      return;
    end
    if (x.fault) begin
      int e = int'(x.lo);
      fault_reports++;
      if (x.hi != x.lo) fail($sformatf("report %s for %s has hi %0d, not lo", what, op.name(), x.hi));
      if (e < op.vstart || e >= op.evl) begin
        fail($sformatf("report %s for %s outside [vstart, evl)", what, op.name()));
        return;
      end
      if (op.reported[e]) fail($sformatf("report %s for %s repeats element %0d", what, op.name(), e));
      else if (!op.elem_fault[e])
        fail($sformatf("report %s for %s, but the model clears element %0d", what, op.name(), e));
      else if (x.cause != op.elem_cause[e] || x.tval != op.elem_tval[e])
        fail($sformatf("report %s for %s, expected cause %0d tval %h", what, op.name(), op.elem_cause[e],
                       op.elem_tval[e]));
      op.reported[e] = 1'b1;
      op.report_cycle[e] = cycle;
      elements++;
    end else begin
      if (x.lo > x.hi || x.lo < op.vstart || x.hi >= op.evl) begin
        fail($sformatf("report %s for %s outside [vstart, evl)", what, op.name()));
        return;
      end
      if (x.cause != '0 || x.tval != '0)
        fail($sformatf("report %s for %s carries cause %0d tval %h, not 0", what, op.name(), x.cause, x.tval));
      for (int e = int'(x.lo); e <= int'(x.hi); e++) begin
        if (op.reported[e]) fail($sformatf("report %s for %s repeats element %0d", what, op.name(), e));
        else if (op.elem_fault[e])
          fail($sformatf("report %s for %s clears element %0d, expected cause %0d tval %h", what, op.name(), e,
                         op.elem_cause[e], op.elem_tval[e]));
        op.reported[e] = 1'b1;
        op.report_cycle[e] = cycle;
        elements++;
      end
    end
    op.reports++;
    if (!window) vcu.take_report(op, x);
  endfunction

  // Physical address of the piece's block
  function logic [PA_W-1:0] expected_paddr(mau_piece_t p);
    return map.paddr({p.vblock[BLOCK_ADDR_W-1:0], BLOCK_W'(0)});
  endfunction

  // One memory access: find its instruction, then check it against the next owed piece
  function mau_op access(mem_access_t a);
    mau_op op;
    mau_piece_t p;
    logic [BLOCK_BYTES-1:0] bytes;
    int k;
    string seen;
    accesses++;
    if (a.store) store_accesses++;
    if (^a === 1'bx) begin
      fail("memory access with unknown bits");
      return null;
    end
    seen = $sformatf("%s paddr %h bytes %h elem %0d field %0d%s", a.store ? "store" : "load", a.paddr, a.bytes,
                     a.elem, a.field, a.last ? " last" : "");
    foreach (vcu.intake_order[i]) begin
      mau_op candidate = vcu.intake_order[i];
      if (candidate.tag != a.tag || candidate.access_closed) continue;
      if (candidate.accesses_left(cycle) == 0) continue;
      op = candidate;
      break;
    end
    if (op == null) begin
      foreach (vcu.all_ops[i])
        if (vcu.all_ops[i].tag == a.tag && vcu.all_ops[i].killed && vcu.all_ops[i].accepted
            && cycle >= vcu.all_ops[i].kill_cycle && cycle - vcu.all_ops[i].kill_cycle < 64) begin
          fail($sformatf("access %s for %s, %0d cycles after its kill broadcast", seen, vcu.all_ops[i].name(),
                         cycle - vcu.all_ops[i].kill_cycle));
          return null;
        end
      fail($sformatf("access %s for tag %0d, which owes no access", seen, a.tag));
      return null;
    end

    // Older instructions must have finished
    foreach (vcu.intake_order[i]) begin
      mau_op older = vcu.intake_order[i];
      if (older == op) break;
      if (!older.access_closed && older.accesses_owed(cycle) > 0)
        fail($sformatf("access %s for %s passes %s, which still owes %0d accesses", seen, op.name(), older.name(),
                       older.accesses_owed(cycle)));
      older.access_closed = 1'b1;
    end

    // Skip pieces that a stop drops
    k = op.next_piece;
    while (k < op.first_fault_piece && op.issue_bytes(k, cycle) == '0) k++;
    p = op.pieces[k];
    bytes = op.issue_bytes(k, cycle);
    if (bytes != p.bytes) trimmed_accesses++;
    if (a.store != op.store || a.bytes != bytes || a.paddr != expected_paddr(p)
        || int'(a.elem) != op.lowest_elem(p, bytes) || int'(a.field) != op.first_field(p, bytes)
        || (a.last && !p.last) || (op.fault_elem == op.evl && !op.stopped && a.last != p.last))
      fail($sformatf("access %s for %s, expected piece %0d of %0d: %s paddr %h bytes %h elem %0d field %0d%s",
                     seen, op.name(), k, op.pieces.size(), op.store ? "store" : "load",
                     expected_paddr(p), bytes, op.lowest_elem(p, bytes), op.first_field(p, bytes),
                     p.last ? " last" : ""));
    if (op.stopped && cycle == op.stop_cycle)
      fail($sformatf("access %s for %s in the cycle of its stop notice, which withdraws it", seen, op.name()));
    if (op.store && op.highest_elem(p, bytes) >= op.release_at(cycle))
      fail($sformatf("store access %s for %s reaches element %0d at release limit %0d", seen, op.name(),
                     op.highest_elem(p, bytes), op.release_at(cycle)));
    if (op.rec < 0) op.rec = int'(a.rec);
    else if (op.rec != int'(a.rec))
      fail($sformatf("access %s for %s names record %0d, earlier ones %0d", seen, op.name(), a.rec, op.rec));
    op.next_piece = k + 1;
    op.accesses++;
    if (op.first_access_cycle < 0) op.first_access_cycle = cycle;
    op.last_access_cycle = cycle;
    return op;
  endfunction

  // Everything owed has arrived
  function void final_check();
    foreach (vcu.all_ops[i]) begin
      mau_op op = vcu.all_ops[i];
      int limit;
      if (!op.accepted || op.abandoned || op.killed) continue;
      if (op.accesses_owed(cycle) > 0)
        fail($sformatf("%s never issued %0d accesses from piece %0d", op.name(), op.accesses_owed(cycle),
                       op.next_piece));
      limit = op.stopped ? op.stop : op.evl;
      if (op.unreported(limit) != "")
        fail($sformatf("%s never reported elements%s", op.name(), op.unreported(limit)));
      if (!op.stopped && op.fault_elem < op.evl)
        fail($sformatf("%s finished without its fault at element %0d", op.name(), op.fault_elem));
    end
  endfunction

  function bit verdict(string extra_failure = "");
    if (extra_failure != "") fail(extra_failure);
    $display("summary: %s errors %0d", counts(), errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      return 1'b1;
    end
    $display("TEST FAILED: %s", first_failure);
    return 1'b0;
  endfunction
endclass
