// Sequential model of the program

class sys_inflight;
  avc_instr instr;
  sys_entry entry;
  sys_vinstr op;
  int tag;
  int stag;
  int stop;
  logic [TVAL_W-1:0] fault_addr;
  bit trapped;
endclass

class sys_seq_model;
  sys_regfile regs;
  sys_memory mem;
  mau_page_map map;
  avc_scoreboard sb;
  sys_inflight inflight[$];

  // Faulting pages are mapped once the trapped instruction retires, as a handler would. The next
  // page is mapped too, so that a resumed segment cannot fault again at its vstart.
  bit map_on_trap = 1'b1;
  bit keep_faulting[logic [VPN_W-1:0]];

  string last_writer[SYS_REGS];
  int cycle;
  bit trace;
  int executed;
  int stopped;
  int stopped_inside_group;
  int unit_errors;
  int pages_mapped;
  int resyncs;

  function new(mau_page_map map, avc_scoreboard sb);
    this.map = map;
    this.sb = sb;
    regs = new();
    mem = new();
  endfunction

  function logic [63:0] load_elem(sys_memory m, logic [VA_W-1:0] va, int bytes);
    logic [63:0] value = '0;
    for (int k = 0; k < bytes; k++) value[k*8+:8] = m.read(map.paddr(va + VA_W'(k)));
    return value;
  endfunction

  // Execute the elements below the stop
  function void execute(sys_regfile rf, sys_memory m, sys_vinstr op, avc_instr instr, int stop);
    int lo = instr.vstart;
    int hi = min2(instr.evl, stop);
    int bits = eew_bits(op.sew);
    if (lo >= hi) return;
    case (op.kind)
      SYS_VREDSUM: begin
        logic [63:0] sum = rf.elem(op.vs1, 0, op.sew);
        for (int i = 0; i < instr.evl; i++)
          if (!op.masked || rf.bit_at(0, i)) sum += rf.elem(op.vs2, i, op.sew);
        rf.set_elem(op.vd, 0, op.sew, trunc_bits(sum, bits));
      end
      SYS_VCOMPRESS: begin
        logic [63:0] picked[$];
        for (int i = 0; i < instr.evl; i++)
          if (rf.bit_at(op.vs1, i)) picked.push_back(rf.elem(op.vs2, i, op.sew));
        foreach (picked[j]) rf.set_elem(op.vd, j, op.sew, picked[j]);
      end
      SYS_VRGATHER, SYS_VSLIDEUP, SYS_VSLIDEDOWN: begin
        logic [63:0] result[int];
        for (int i = lo; i < hi; i++) begin
          logic [63:0] from;
          if (op.masked && !rf.bit_at(0, i)) continue;
          if (op.kind == SYS_VRGATHER) begin
            from = rf.elem(op.vs1, i, op.sew);
            result[i] = from < 64'(op.vlmax()) ? rf.elem(op.vs2, int'(from), op.sew) : '0;
          end else if (op.kind == SYS_VSLIDEUP) begin
            if (64'(i) >= op.imm) result[i] = rf.elem(op.vs2, i - int'(op.imm), op.sew);
          end else begin
            from = 64'(i) + op.imm;
            result[i] = from < 64'(op.vlmax()) ? rf.elem(op.vs2, int'(from), op.sew) : '0;
          end
        end
        foreach (result[i]) rf.set_elem(op.vd, i, op.sew, result[i]);
      end
      SYS_VMSLTU:
        for (int i = lo; i < hi; i++)
          if (!op.masked || rf.bit_at(0, i))
            rf.set_bit(op.vd, i, sys_calc(op.kind, op.sew, rf.elem(op.vs2, i, op.sew), rf.elem(op.vs1, i, op.sew),
                                          '0) != 0);
      SYS_LOAD, SYS_STORE: begin
        int field_regs = op.regs_of(op.sew);
        for (int i = lo; i < hi; i++) begin
          logic [63:0] index = op.mode == MEM_INDEXED ? rf.elem(op.vs2, i, op.idx_eew) : '0;
          if (op.masked && !rf.bit_at(0, i)) continue;
          for (int f = 0; f < op.nf; f++) begin
            logic [VA_W-1:0] va = op.addr(i, f, index);
            if (op.kind == SYS_LOAD) begin
              rf.set_elem(op.vd + f * field_regs, i, op.sew, load_elem(m, va, op.elem_bytes()));
            end else begin
              logic [63:0] value = rf.elem(op.vd + f * field_regs, i, op.sew);
              for (int k = 0; k < op.elem_bytes(); k++) m.write(map.paddr(va + VA_W'(k)), value[k*8+:8]);
            end
          end
        end
      end
      default: begin
        eew_e wide = op.dst_eew();
        for (int i = lo; i < hi; i++) begin
          logic [63:0] b;
          if (op.masked && !rf.bit_at(0, i)) continue;
          b = op.kind inside {SYS_VXOR, SYS_VAND, SYS_VNSRL} ? op.imm : rf.elem(op.vs1, i, op.sew);
          rf.set_elem(op.vd, i, wide, sys_calc(op.kind, op.sew, rf.elem(op.vs2, i, op.vs2_eew()), b,
                                              rf.elem(op.vd, i, wide)));
        end
      end
    endcase
  endfunction

  function void dispatched(avc_instr instr, sys_vinstr op, vcu_tag_t tag, sys_entry entry);
    sys_inflight e = new();
    e.instr = instr;
    e.entry = entry;
    e.op = op;
    e.tag = int'(tag);
    e.stag = int'(instr.stag);
    e.stop = instr.evl;
    inflight.push_back(e);
  endfunction

  function int find(int tag, int stag);
    foreach (inflight[i]) if (inflight[i].tag == tag && (stag < 0 || inflight[i].stag == stag)) return i;
    return -1;
  endfunction

  // Apply the VCU's notices, the retire record first
  function void notices(avc_out_t out);
    int at;
    if (out.ret_valid === 1'b1) begin
      at = find(int'(out.ret.tag), int'(out.ret.stag));
      if (at < 0) begin
        sb.fail($sformatf("sequential model: retire record for tag %0d stag %0d names no instruction in flight",
                          out.ret.tag, out.ret.stag));
      end else begin
        sys_inflight e = inflight[at];
        int stop = e.instr.evl;
        if (at != 0)
          sb.fail($sformatf("sequential model: %s retires ahead of %0d older instructions", e.op.name(), at));
        case (out.ret.outcome)
          RET_TRAPPED, RET_INTERRUPTED: stop = int'(out.ret.vstart);
          RET_TRIMMED: stop = int'(out.ret.vl);
          default: stop = e.instr.evl;
        endcase
        if (stop < e.instr.evl) stopped++;
        if (out.ret.outcome inside {RET_TRAPPED, RET_TRIMMED} && stop == e.instr.vstart
            && stop % elems_per_group(e.instr.eew) != 0)
          stopped_inside_group++;
        execute(regs, mem, e.op, e.instr, stop);
        executed++;
        check_unit_data(e, stop);
        if (e.op.kind != SYS_STORE && stop > e.instr.vstart)
          for (int r = 0; r < e.op.dst_regs(); r++) begin
            last_writer[(e.op.vd + r) % SYS_REGS] = e.op.name();
            if (trace) $display("  model: %s leaves v%0d %h", e.op.name(), (e.op.vd + r) % SYS_REGS,
                                regs.regs[(e.op.vd + r) % SYS_REGS]);
          end
        if (out.ret.outcome == RET_TRAPPED && e.trapped && map_on_trap) begin
          for (int p = 0; p < 2; p++) begin
            logic [VPN_W-1:0] vpn = e.fault_addr[VA_W-1:PAGE_W] + VPN_W'(p);
            if (keep_faulting.exists(vpn)) continue;
            map.set(vpn, 1'b0);
          end
          pages_mapped++;
        end
        inflight.delete(at);
      end
    end
    if (out.kill_valid === 1'b1)
      for (int i = inflight.size() - 1; i >= 0; i--)
        if (out.kill_mask[inflight[i].tag]) inflight.delete(i);
    if (out.ans_event_valid === 1'b1 && out.ans_event.kind inside {ANS_TRAP, ANS_TRIM}) begin
      at = find(int'(out.ans_event.tag), int'(out.ans_event.stag));
      if (at >= 0) begin
        inflight[at].stop = out.ans_event.kind == ANS_TRIM ? int'(out.ans_event.vl) : int'(out.ans_event.vstart);
        inflight[at].trapped = out.ans_event.kind == ANS_TRAP && out.ans_event.cause inside {CAUSE_LOAD_PAGE,
            CAUSE_STORE_PAGE, CAUSE_LOAD_ACCESS, CAUSE_STORE_ACCESS};
        inflight[at].fault_addr = out.ans_event.tval;
      end
    end
    if (out.irq_accept_valid === 1'b1 && !out.irq_accept.after && !out.irq_accept.idle) begin
      at = find(int'(out.irq_accept.tag), int'(out.irq_accept.stag));
      if (at >= 0) inflight[at].stop = int'(out.irq_accept.vstart);
    end
  endfunction

  // Check the units' writes and store data of a retiring instruction, so that a hazard is
  // reported at the first instruction that computed a wrong value
  function void check_unit_data(sys_inflight e, int stop);
    sys_entry b = e.entry;
    int shown = 0;
    if (b == null) return;
    foreach (b.written_reg[k]) begin
      int r = b.written_reg[k];
      logic [VLEN-1:0] wrong = (regs.regs[r] ^ b.written_data[k]) & b.written_mask[k];
      if (wrong == '0) continue;
      unit_errors++;
      if (shown++ < 2)
        sb.fail($sformatf("%s wrote v%0d = %h under mask %h, the sequential model has %h", e.op.name(), r,
                          b.written_data[k], b.written_mask[k], regs.regs[r]));
    end
    if (e.op.kind == SYS_STORE)
      foreach (b.store_value[key]) begin
        int elem = key % 256;
        int field = key / 256;
        logic [63:0] expected;
        if (elem < e.instr.vstart || elem >= stop) continue;
        expected = regs.elem(e.op.vd + field * e.op.regs_of(e.op.sew), elem, e.op.sew);
        if (b.store_value[key] === expected) continue;
        unit_errors++;
        if (shown++ < 2)
          sb.fail($sformatf("%s handed element %0d field %0d = %h to the store buffer, the sequential model has %h",
                            e.op.name(), elem, field, b.store_value[key], expected));
      end
  endfunction

  // Registers as the instructions in flight leave them at their known stops, which are the
  // mask and indices that a memory instruction dispatched now must read
  function sys_regfile speculative();
    sys_regfile rf = new();
    sys_memory m = new();
    rf.copy_from(regs);
    m.below = mem;
    foreach (inflight[i]) execute(rf, m, inflight[i].op, inflight[i].instr, inflight[i].stop);
    return rf;
  endfunction

  // Take the bench's state after a reset
  function void resync(sys_regfile rf, sys_memory m);
    regs.copy_from(rf);
    mem.copy_from(m);
    inflight.delete();
    resyncs++;
  endfunction
endclass
