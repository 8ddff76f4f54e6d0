// Load return path: the load FU writes a group only once its data is back

typedef struct {
  mau_op op;
  int elem;
  int due;
} sys_load_data_t;

class sys_load_return;
  int latency = 20;
  sys_load_data_t flight[$];
  mau_op op_of[avc_instr];

  // Figures
  int loads;
  int held_cycles;
  int longest_hold;
  int hold_start[avc_fu_job];

  function void take(avc_instr instr, mau_op op);
    op_of[instr] = op;
  endfunction

  function void reset();
    flight.delete();
    op_of.delete();
    hold_start.delete();
  endfunction

  // Note each load access on its transfer
  function void observe(mau_env menv, mau_in_t in, mau_out_t out, int cycle);
    if (in.rst_n !== 1'b1) begin
      flight.delete();
      return;
    end
    if (out.mem_valid === 1'b1 && in.mem_ready === 1'b1 && !out.mem.store && menv.mem.access_ops.size() > 0
        && menv.mem.access_ops[$] != null) begin
      sys_load_data_t data;
      data.op = menv.mem.access_ops[$];
      data.elem = int'(out.mem.elem);
      data.due = cycle + latency;
      flight.push_back(data);
      loads++;
    end
  endfunction

  // Elements below this bound have had every access returned in cycle c
  function int ready_below(mau_op op, int c);
    int k;
    while (flight.size() > 0 && flight[0].due <= c) void'(flight.pop_front());

    // Accesses leave and return in piece order, so the oldest one outstanding bounds the data
    foreach (flight[i]) if (flight[i].op == op) return flight[i].elem;
    k = op.next_piece;
    while (k < op.first_fault_piece && op.issue_bytes(k, c) == '0) k++;
    if (k < op.first_fault_piece) return op.lowest_elem(op.pieces[k], op.issue_bytes(k, c));
    return op.evl;
  endfunction

  // Push back the completion of every granted load group whose data is still out
  function void hold(avc_fu_model unit, int c);
    foreach (unit.writing[i]) begin
      avc_fu_job job = unit.writing[i];
      mau_op op;
      int top;
      if (!op_of.exists(job.instr)) continue;
      op = op_of[job.instr];
      top = min2((job.group + 1) * elems_per_group(job.instr.eew), op.end_elem());
      if (job.cpl_cycle > c || ready_below(op, c) >= top) begin
        if (hold_start.exists(job)) begin
          longest_hold = max2(longest_hold, c - hold_start[job]);
          hold_start.delete(job);
        end
        continue;
      end
      if (!hold_start.exists(job)) hold_start[job] = c;
      job.cpl_cycle = c + 1;
      held_cycles++;
    end
  endfunction

  function string counts();
    return $sformatf("load accesses %0d, group completions held %0d cycles for data, longest %0d",
                     loads, held_cycles, longest_hold);
  endfunction
endclass
