// Functional units fed by the issue block's steps

class sys_job;
  sys_entry entry;
  issue_step_t step;
  int group;
  int field;
  int write_group;
  int write_field;
  int lo;
  int hi;
  int take_cycle;
  bit read_done;
  bit writes;
  int ready_cycle = NEVER;
  bit granted;
  int limit;
  int cpl_cycle = NEVER;

  // Read results
  logic [VLEN-1:0] data;
  logic [VLEN-1:0] mask;
  logic [63:0] value[int];
  bit active[int];

  function string name();
    return $sformatf("step (%0d, %0d) [%0d, %0d] lanes %b of %s", group, field, lo, hi, step.lanes, entry.name());
  endfunction
endclass

class sys_fu extends avc_fu_model;
  sys_bench bench;
  sys_job jobs[$];
  sys_job presented;

  // Step port, and the step left waiting last cycle
  logic step_valid;
  issue_step_t step;
  bit step_ready;
  bit waiting_step;
  issue_step_t waited;

  // Rates
  int ready_pct = 80;
  int depth = 6;
  int request_delay_max = 2;
  int cpl_delay_max = 2;

  // Figures
  int steps_taken;
  int steps_dropped;
  int writes_done;
  int poisoned_lanes;

  function new(op_class_e unit, avc_knobs knobs, sys_bench bench);
    super.new(unit, knobs);
    this.bench = bench;
  endfunction

  virtual function bit idle();
    return jobs.size() == 0;
  endfunction

  // Steps come from the issue block, not from the dispatch
  virtual function void accept(avc_instr instr, int cycle);
  endfunction

  virtual function void reset();
    jobs.delete();
    waiting_step = 1'b0;
    presented = null;
    request_on = 1'b0;
    step_ready = 1'b0;
  endfunction

  // Read a source bit; a lane the step leaves out reads back inverted
  function bit lane_bit(sys_job job, int r, int b);
    bit value = bench.regs.bit_at(r, b);
    if (!job.step.lanes[b / LANE_BITS]) return !value;
    return value;
  endfunction

  function logic [63:0] read_at(sys_job job, int r, int index, eew_e eew);
    int per = elems_per_group(eew);
    int bits = eew_bits(eew);
    logic [63:0] value = '0;
    for (int b = 0; b < bits; b++) value[b] = lane_bit(job, r + index / per, (index % per) * bits + b);
    return value;
  endfunction

  // First register of a role
  function int src_reg(sys_job job, sys_role_e role);
    return int'(job.step.src_reg[job.entry.op.slot[role]]);
  endfunction

  // Element of a per-step source
  function logic [63:0] step_source(sys_job job, sys_role_e role, int i, eew_e eew);
    int per = elems_per_group(eew);
    int step_per = elems_per_group(job.entry.op.step_eew());
    int r = src_reg(job, role);
    if (eew > job.entry.op.step_eew()) r += (i % step_per) / per;
    return read_at(job, r, i % per, eew);
  endfunction

  function bit active(sys_job job, int i);
    if (!job.entry.op.masked) return 1'b1;
    return lane_bit(job, 0, i);
  endfunction

  // Place a result in the step's lanes
  function void place(sys_job job, int i, eew_e eew, logic [63:0] value);
    int per = elems_per_group(eew);
    int bits = eew_bits(eew);
    for (int b = 0; b < bits; b++) begin
      int at = (i % per) * bits + b;
      job.data[at] = value[b];
      job.mask[at] = job.step.lanes[at / LANE_BITS];
    end
  endfunction

  // Read the sources and compute the step
  function void read(sys_job job);
    sys_vinstr op = job.entry.op;
    sys_entry e = job.entry;
    job.data = '0;
    job.mask = '0;
    job.read_done = 1'b1;
    for (int i = job.lo; i <= job.hi; i++) job.active[i] = active(job, i);
    case (op.kind)
      SYS_LOAD: ;
      SYS_STORE:
        for (int i = job.lo; i <= job.hi; i++) job.value[i] = step_source(job, ROLE_VD, i, op.sew);
      SYS_VREDSUM: begin
        if (!e.sum_first) begin
          e.sum = read_at(job, src_reg(job, ROLE_VS1), 0, op.sew);
          e.sum_first = 1'b1;
        end
        for (int i = job.lo; i <= job.hi; i++)
          if (job.active[i]) e.sum += step_source(job, ROLE_VS2, i, op.sew);
        if (job.step.last) place(job, 0, op.sew, trunc_bits(e.sum, eew_bits(op.sew)));
      end
      SYS_VMSLTU: begin
        for (int i = job.lo; i <= job.hi; i++) begin
          if (!job.active[i]) continue;
          e.result_bits[i] = sys_calc(op.kind, op.sew, step_source(job, ROLE_VS2, i, op.sew),
                                      step_source(job, ROLE_VS1, i, op.sew), '0) != 0;
          e.result_mask[i] = job.step.lanes[i / LANE_BITS];
        end
        if (job.step.last) begin
          job.data = e.result_bits;
          job.mask = e.result_mask;
        end
      end
      SYS_VCOMPRESS: begin
        logic [63:0] picked[$];
        int base = src_reg(job, ROLE_VS2);
        for (int i = 0; i < e.instr.evl; i++)
          if (lane_bit(job, src_reg(job, ROLE_VS1), i)) picked.push_back(read_at(job, base, i, op.sew));
        for (int j = job.lo; j <= job.hi; j++) if (j < picked.size()) place(job, j, op.sew, picked[j]);
      end
      SYS_VRGATHER, SYS_VSLIDEUP, SYS_VSLIDEDOWN: begin
        int base = src_reg(job, ROLE_VS2);
        for (int i = job.lo; i <= job.hi; i++) begin
          logic [63:0] from;
          if (!job.active[i]) continue;
          if (op.kind == SYS_VRGATHER) begin
            from = step_source(job, ROLE_VS1, i, op.sew);
            place(job, i, op.sew, from < 64'(op.vlmax()) ? read_at(job, base, int'(from), op.sew) : '0);
          end else if (op.kind == SYS_VSLIDEUP) begin
            if (64'(i) >= op.imm) place(job, i, op.sew, read_at(job, base, i - int'(op.imm), op.sew));
          end else begin
            from = 64'(i) + op.imm;
            place(job, i, op.sew, from < 64'(op.vlmax()) ? read_at(job, base, int'(from), op.sew) : '0);
          end
        end
      end
      default: begin
        eew_e wide = op.dst_eew();
        for (int i = job.lo; i <= job.hi; i++) begin
          logic [63:0] a;
          logic [63:0] b;
          logic [63:0] c = '0;
          if (!job.active[i]) continue;
          a = step_source(job, ROLE_VS2, i, op.vs2_eew());
          b = op.kind inside {SYS_VXOR, SYS_VAND, SYS_VNSRL} ? op.imm : step_source(job, ROLE_VS1, i, op.sew);
          if (op.kind == SYS_VMACC) c = step_source(job, ROLE_VD, i, op.sew);
          place(job, i, wide, sys_calc(op.kind, op.sew, a, b, c));
        end
      end
    endcase
    if (job.writes) job.ready_cycle = cycle + 1 + urange(0, request_delay_max);
    if (job.step.lanes != '1) poisoned_lanes++;
  endfunction

  // A load step waits for its data below the stop. When no more data can come, the write
  // goes ahead and reports every element without data.
  function bit load_ready(sys_job job);
    int top = min2(job.hi, job.entry.stop - 1);
    for (int i = job.lo; i <= top; i++)
      if (job.active[i] && !bench.load_present(job.entry, job.field, i)) return bench.load_settled(job.entry);
    return 1'b1;
  endfunction

  function bit ready(sys_job job);
    if (!job.read_done || !job.writes || job.granted || job.ready_cycle > cycle) return 1'b0;
    if (job.entry.op.kind == SYS_LOAD) return load_ready(job);
    return 1'b1;
  endfunction

  function void stage(sys_job job, logic [VLEN-1:0] data, logic [VLEN-1:0] mask);
    bench.regs.stage(int'(job.step.dst_reg), data, mask);
    job.entry.written_reg.push_back(int'(job.step.dst_reg));
    job.entry.written_data.push_back(data);
    job.entry.written_mask.push_back(mask);
  endfunction

  // Write the granted group below the limit
  function void write(sys_job job);
    sys_vinstr op = job.entry.op;
    sys_entry e = job.entry;
    int top = min2(job.hi, job.limit - 1);
    writes_done++;
    case (op.kind)
      SYS_STORE:
        for (int i = job.lo; i <= top; i++)
          if (job.active[i]) e.store_value[job.field*256+i] = job.value[i];
      SYS_LOAD: begin
        for (int i = job.lo; i <= top; i++) begin
          logic [63:0] value = 64'hdead_beef_dead_beef;
          if (!job.active[i]) continue;
          if (bench.load_present(e, job.field, i)) begin
            value = e.load_value[job.field*256+i];
          end else begin
            bench.missing_load_data++;
            bench.sb.fail($sformatf("load FU writes element %0d of %s, whose data never came back", i, job.name()));
          end
          place(job, i, op.sew, value);
        end
        stage(job, job.data, job.mask);
      end
      SYS_VMSLTU: begin
        logic [VLEN-1:0] below = '0;
        for (int i = 0; i < min2(e.instr.evl, job.limit); i++) below[i] = 1'b1;
        stage(job, job.data, job.mask & below);
      end
      SYS_VREDSUM: stage(job, job.data, job.mask);
      default: begin
        logic [VLEN-1:0] below = '0;
        eew_e wide = op.dst_eew();
        for (int i = job.lo; i <= top; i++) begin
          int per = elems_per_group(wide);
          for (int b = 0; b < eew_bits(wide); b++) below[(i % per) * eew_bits(wide) + b] = 1'b1;
        end
        stage(job, job.data, job.mask & below);
      end
    endcase
  endfunction

  virtual function void drive(ref avc_in_t in);
    int fu = int'(unit);
    sys_job due;
    in.wr_req_valid[fu] = 1'b0;
    in.wr_req[fu] = random_write_req_t();
    in.cpl_valid[fu] = 1'b0;
    in.cpl[fu] = random_complete_t();
    step_ready = jobs.size() < depth && chance(ready_pct);

    // Request the oldest ready group
    presented = null;
    foreach (jobs[i])
      if (ready(jobs[i])) begin
        presented = jobs[i];
        break;
      end
    request_on = presented != null;
    if (request_on) begin
      in.wr_req_valid[fu] = 1'b1;
      in.wr_req[fu].tag = vcu_tag_t'(presented.entry.tag);
      in.wr_req[fu].group = GROUP_W'(presented.write_group);
      in.wr_req[fu].field = FIELD_W'(presented.write_field);
    end

    // Report one completion
    foreach (jobs[i])
      if (jobs[i].granted && jobs[i].cpl_cycle <= cycle) begin
        due = jobs[i];
        jobs.delete(i);
        break;
      end
    if (due != null) begin
      in.cpl_valid[fu] = 1'b1;
      in.cpl[fu] = '0;
      in.cpl[fu].tag = vcu_tag_t'(due.entry.tag);
      in.cpl[fu].group = GROUP_W'(due.write_group);
      in.cpl[fu].field = FIELD_W'(due.write_field);
    end
  endfunction

  // Take a step
  function void take();
    sys_entry e = bench.owner[step.tag];
    sys_job job;
    int key = int'(step.group) * 8 + int'(step.field);
    steps_taken++;

    // Drop a step taken in its kill or retire cycle
    if (e != null && e.op.unit == unit && (e.kill_cycle == cycle || e.retire_cycle == cycle)) begin
      steps_dropped++;
      return;
    end
    if (e == null || !e.live() || e.op.unit != unit) begin
      bench.sb.fail($sformatf("FU %0d takes a step for tag %0d, which holds no instruction of this unit%s", unit,
                              step.tag, e == null ? "" : $sformatf(" (%s)", e.name())));
      return;
    end
    if (e.taken.exists(key)) begin
      bench.sb.fail($sformatf("FU %0d takes step (%0d, %0d) of %s a second time", unit, step.group, step.field,
                              e.name()));
      return;
    end
    e.taken[key] = 1'b1;
    job = new();
    job.entry = e;
    job.step = step;
    job.group = int'(step.group);
    job.field = int'(step.field);
    job.lo = int'(step.elem_lo);
    job.hi = int'(step.elem_hi);
    job.take_cycle = cycle;
    job.writes = !e.op.single_group() || step.last;
    job.write_group = e.op.single_group() ? 0 : job.group;
    job.write_field = e.op.single_group() ? 0 : job.field;
    if (job.lo < e.instr.vstart || job.hi >= e.instr.evl || job.lo > job.hi)
      bench.sb.fail($sformatf("FU %0d takes %s outside [vstart %0d, evl %0d)", unit, job.name(), e.instr.vstart,
                              e.instr.evl));
    jobs.push_back(job);
  endfunction

  virtual function void observe(avc_in_t in, avc_out_t out);
    int fu = int'(unit);

    // Read before this cycle's writes
    foreach (jobs[i]) if (!jobs[i].read_done && jobs[i].take_cycle < cycle) read(jobs[i]);

    if (request_on) begin
      busy_cycles++;
      if (out.wr_grant[fu] === 1'b1) begin
        presented.granted = 1'b1;
        presented.limit = int'(out.wr_elem_limit[fu]);
        presented.cpl_cycle = cycle + 1 + urange(0, cpl_delay_max);
        write(presented);
      end else begin
        stall_cycles++;
      end
    end else if (jobs.size() > 0) begin
      busy_cycles++;
    end

    // Retire steps that write nothing
    for (int i = jobs.size() - 1; i >= 0; i--) if (jobs[i].read_done && !jobs[i].writes) jobs.delete(i);

    check_stable();
    if (step_valid === 1'b1 && step_ready) take();
    waiting_step = step_valid === 1'b1 && !step_ready;
    waited = step;
  endfunction

  // Check that a waiting step stays presented
  function void check_stable();
    sys_entry e;
    if (!waiting_step || (step_valid === 1'b1 && step === waited)) return;
    e = bench.owner[waited.tag];
    if (e == null || e.kill_cycle == cycle - 1 || e.retire_cycle == cycle - 1 || e.retired || e.dead) return;
    if (e.stop_cycle == cycle - 1 && int'(waited.group) * elems_per_group(e.op.step_eew()) >= e.stop) return;
    bench.sb.fail($sformatf("FU %0d: step (%0d, %0d) of %s withdrawn or changed before it was taken", unit,
                            waited.group, waited.field, e.name()));
  endfunction

  // First element of a step's group
  function int group_start(sys_job job);
    return job.group * elems_per_group(job.entry.op.step_eew());
  endfunction

  // Drop steps of killed or retired instructions, and ungranted ones whose group starts at or
  // above a stop
  virtual function void squash(avc_out_t out);
    for (int i = jobs.size() - 1; i >= 0; i--) begin
      sys_job job = jobs[i];
      sys_entry e = job.entry;
      if (e.dead || (!job.granted && (e.retired || (group_start(job) >= e.stop && !e.op.single_group())))) begin
        jobs.delete(i);
        steps_dropped++;
      end
    end
  endfunction
endclass
