// Output monitor: event counts and the cycle trace

class avc_monitor;
  bit trace;
  int ready_cycles;
  int grants[NUM_FUS];
  int requests[NUM_FUS];
  int answers;
  int records;
  int releases;
  int settled;
  int live_cycles;
  int reset_cycles;

  function new();
    trace = $test$plusargs("TRACE");
  endfunction

  function void sample(int cycle, avc_in_t in, avc_out_t out);
    if (in.rst_n !== 1'b1) reset_cycles++;
    if (out.disp_ready === 1'b1) ready_cycles++;
    for (int f = 0; f < NUM_FUS; f++) begin
      if (in.wr_req_valid[f] === 1'b1) requests[f]++;
      if (out.wr_grant[f] === 1'b1) grants[f]++;
    end
    if (out.ans_valid === 1'b1) answers++;
    if (out.ret_valid === 1'b1) records++;
    if (out.rel_valid === 1'b1) releases++;
    if (out.flagq_settled === 1'b1) settled++;
    if (out.chain_live !== '0) live_cycles++;
    if (trace) print(cycle, in, out);
  endfunction

  // One line per cycle with every transfer
  function void print(int cycle, avc_in_t in, avc_out_t out);
    string line = "";
    if (in.rst_n !== 1'b1) line = {line, " reset"};
    if (in.disp_valid && out.disp_ready)
      line = {line, $sformatf(" disp tag %0d stag %0d", out.disp_tag, in.disp.stag)};
    if (in.resolve_valid) line = {line, $sformatf(" resolve %0d", in.resolve_stag)};
    if (in.flush_valid) line = {line, $sformatf(" flush %0d", in.flush_stag)};
    for (int f = 0; f < NUM_FUS; f++) begin
      if (in.wr_req_valid[f])
        line = {line, $sformatf(" req%0d %0d.%0d.%0d%s", f, in.wr_req[f].tag, in.wr_req[f].group,
                                in.wr_req[f].field, out.wr_grant[f] ? "+" : "-")};
      if (in.cpl_valid[f])
        line = {line, $sformatf(" cpl%0d %0d.%0d.%0d", f, in.cpl[f].tag, in.cpl[f].group, in.cpl[f].field)};
    end
    for (int p = 0; p < XLATE_PORTS; p++)
      if (in.xlate_valid[p])
        line = {line, $sformatf(" xl %0d%s[%0d:%0d]", in.xlate[p].tag, in.xlate[p].fault ? "!" : "",
                                in.xlate[p].lo, in.xlate[p].hi)};
    if (out.ans_valid) line = {line, $sformatf(" ans %0d", out.ans_stag)};
    if (out.ans_event_valid)
      line = {line, $sformatf(" event %s tag %0d stag %0d vstart %0d vl %0d", out.ans_event.kind.name(),
                              out.ans_event.tag, out.ans_event.stag, out.ans_event.vstart, out.ans_event.vl)};
    if (out.kill_valid) line = {line, $sformatf(" kill %b", out.kill_mask)};
    if (out.rel_valid) line = {line, $sformatf(" rel %0d<%0d", out.rel.tag, out.rel.limit)};
    if (out.ret_valid)
      line = {line, $sformatf(" ret tag %0d stag %0d %s", out.ret.tag, out.ret.stag, out.ret.outcome.name())};
    if (in.flagq_valid) line = {line, $sformatf(" query %0d", in.flagq_stag)};
    if (in.irq_pending) line = {line, " irq"};
    if (out.irq_accept_valid)
      line = {line, $sformatf(" accept stag %0d after %b idle %b vstart %0d", out.irq_accept.stag,
                              out.irq_accept.after, out.irq_accept.idle, out.irq_accept.vstart)};
    if (out.flagq_settled) line = {line, " settled"};
    if (line != "") $display("trace %0d:%s", cycle, line);
  endfunction

  function void report();
    string grant_line = "";
    for (int f = 0; f < NUM_FUS; f++) grant_line = {grant_line, $sformatf(" %0d/%0d", grants[f], requests[f])};
    $display("monitor: ready %0d cycles, grants/request cycles%s, answers %0d, records %0d, releases %0d, settled %0d, live %0d cycles, reset %0d cycles",
             ready_cycles, grant_line, answers, records, releases, settled, live_cycles, reset_cycles);
  endfunction
endclass
