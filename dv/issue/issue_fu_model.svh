// Functional unit model

typedef struct {
  issue_instr instr;
  int index;
  int due;
  bit phantom;
  bit end_report;
} issue_report_t;

// What a report of this cycle wrote, for the register file
typedef struct {
  bit valid;
  issue_instr instr;
  reg_mask_t regs;
  bit phantom;
} issue_write_t;

class issue_fu_model;
  int fu;
  issue_knobs knobs;
  issue_report_t pending[$];
  issue_instr end_watch[$];
  int cycle;

  // Test control
  int ready_low_until = -1;
  bit ready_forced;
  bit ready_value;

  // Counts
  int takes;
  int drops;
  int reports;
  int phantoms;
  int out_of_order;

  function new(int fu, issue_knobs knobs);
    this.fu = fu;
    this.knobs = knobs;
  endfunction

  function void reset();
    pending.delete();
    end_watch.delete();
  endfunction

  function bit idle();
    return pending.size() == 0 && end_watch.size() == 0;
  endfunction

  function int latency(issue_instr instr);
    if (instr.fixed_latency >= 0) return instr.fixed_latency;
    return urange(knobs.fu_latency_min[fu], knobs.fu_latency_max[fu]);
  endfunction

  function logic ready();
    if (ready_forced) return ready_value;
    if (cycle <= ready_low_until) return 1'b0;
    return chance(knobs.fu_ready_pct_of[fu]);
  endfunction

  // The FU takes a step; it drops one of a killed tag or of a group that starts at or above a stop.
  // A kept group is completed even when the stop leaves it no element to write.
  function void take(issue_instr instr, int index, int t);
    takes++;
    if (instr.vcu_kill_cycle <= t || instr.forgotten || instr.dead(t + 1)
        || instr.group_start(index) >= instr.vcu_stop) begin
      drops++;
      return;
    end
    instr.taken[index] = 1'b1;
    if (instr.end_dst()) begin
      if (!instr.end_scheduled) begin
        foreach (end_watch[i]) if (end_watch[i] == instr) return;
        end_watch.push_back(instr);
      end
    end else begin
      pending.push_back('{instr: instr, index: index, due: t + latency(instr), phantom: 1'b0, end_report: 1'b0});
    end
  endfunction

  // A destination written at the end is reported once every step below the stop is taken
  function void watch_ends(int t);
    for (int i = end_watch.size() - 1; i >= 0; i--) begin
      issue_instr instr = end_watch[i];
      int last = instr.steps_below(instr.vcu_stop);
      bit all_taken = 1'b1;
      if (instr.vcu_kill_cycle < NEVER || instr.forgotten || instr.dead(t)) begin
        end_watch.delete(i);
        continue;
      end
      for (int k = 0; k < last; k++) if (!instr.taken[k]) all_taken = 1'b0;
      if (last == 0) begin
        end_watch.delete(i);
        continue;
      end
      if (all_taken) begin
        instr.end_scheduled = 1'b1;
        pending.push_back('{instr: instr, index: 0, due: t + latency(instr), phantom: 1'b0, end_report: 1'b1});
        end_watch.delete(i);
      end
    end
  endfunction

  // Reports still owed for a killed instruction become stale reports inside the drain window or vanish
  function void notice_kill(issue_instr instr, int broadcast);
    for (int i = pending.size() - 1; i >= 0; i--)
      if (pending[i].instr == instr && !pending[i].phantom) begin
        if (chance(knobs.phantom_pct)) begin
          pending[i].phantom = 1'b1;
          pending[i].due = urange(broadcast, broadcast + KILL_DRAIN - 1);
        end else pending.delete(i);
      end
  endfunction

  function void notice_stop(issue_instr instr);
    for (int i = pending.size() - 1; i >= 0; i--)
      if (pending[i].instr == instr && !pending[i].phantom && !pending[i].end_report
          && instr.group_start(pending[i].index) >= instr.vcu_stop)
        pending.delete(i);
  endfunction

  // Drop what a replacing dispatch removed from the VCU
  function void forget(issue_instr instr);
    for (int i = pending.size() - 1; i >= 0; i--) if (pending[i].instr == instr) pending.delete(i);
    for (int i = end_watch.size() - 1; i >= 0; i--) if (end_watch[i] == instr) end_watch.delete(i);
  endfunction

  // Send the earliest report that is due
  function issue_write_t drive(ref issue_in_t in, input int t);
    issue_write_t write = '{valid: 1'b0, instr: null, regs: '0, phantom: 1'b0};
    int pick = -1;
    cycle = t;
    in.step_ready[fu] = ready();
    watch_ends(t);
    for (int i = pending.size() - 1; i >= 0; i--)
      if (pending[i].phantom && pending[i].due < t) pending.delete(i);
    foreach (pending[i])
      if (pending[i].due <= t && (pick < 0 || pending[i].due < pending[pick].due)) pick = i;
    if (pick < 0) return write;
    begin
      issue_report_t report = pending[pick];
      issue_instr instr = report.instr;
      foreach (pending[i]) if (i < pick && pending[i].due > report.due) out_of_order++;
      pending.delete(pick);
      in.cpl_valid[fu] = 1'b1;
      in.cpl[fu] = random_complete_t();
      in.cpl[fu].tag = instr.tag;
      if (report.end_report) begin
        in.cpl[fu].group = '0;
        in.cpl[fu].field = '0;
      end else begin
        in.cpl[fu].group = GROUP_W'(instr.steps[report.index].group);
        in.cpl[fu].field = FIELD_W'(instr.steps[report.index].field);
      end
      write.valid = 1'b1;
      write.instr = instr;
      write.phantom = report.phantom;
      if (report.phantom) begin
        phantoms++;
        return write;
      end
      reports++;
      instr.reports++;
      instr.last_report = t;
      if (report.end_report) begin
        instr.end_reported = 1'b1;
        write.regs = reg_bit(instr.dst.base);
      end else begin
        instr.reported[report.index] = 1'b1;
        instr.report_cycle[report.index] = t;
        write.regs = instr.steps[report.index].write_regs;
      end
    end
    return write;
  endfunction
endclass
