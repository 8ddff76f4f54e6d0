// Instruction and its expected steps

class issue_instr;
  static int next_seq;
  int seq;
  issue_kind_e kind = KIND_DIRECTED;
  string note = "";

  // Dispatch payload
  vcu_tag_t tag;
  scalar_tag_t stag;
  op_class_e fu;
  int evl;
  int vstart;
  eew_e eew;
  int nf = 1;
  bit masked;
  issue_dst_t dst;
  issue_src_t src[NUM_SRCS];

  // Expected sequence
  int elems;
  int first_group;
  int groups;
  bit well_formed;
  bit malformed;
  issue_ref_step_t steps[$];
  vreg_t reads[$];
  reg_mask_t malformed_write;
  reg_mask_t malformed_read;

  // VCU side
  int dispatch_cycle = NEVER;
  int order = NEVER;
  int vcu_kill_cycle = NEVER;
  int retire_cycle = NEVER;
  bit forgotten;
  int vcu_stop = NEVER;
  int vcu_stop_cycle = NEVER;
  issue_stop_e stop_kind = STOP_NONE;
  int fixed_latency = -1;

  // Block side, as the notices reach it
  int kill_cycle = NEVER;
  int free_cycle = NEVER;
  int drop_cycle = NEVER;
  bit reset_lost;
  int stop_elem = NEVER;
  int stop_cycle = NEVER;
  int end_step;
  int accept;
  reg_mask_t write_left;
  reg_mask_t read_steps;
  int take_cycle[$];
  int first_present = NEVER;
  bit joined;
  bit overflow;
  int next_read;

  // FU side
  bit taken[$];
  bit reported[$];
  int report_cycle[$];
  bit end_scheduled;
  bit end_reported;
  int last_report = -1;
  int reports;

  function new();
    seq = next_seq++;
    foreach (src[s]) src[s] = '{kind: SRC_NONE, base: '0, count: '0, eew: EEW_8};
    dst = '{kind: DST_NONE, base: '0, count: '0, eew: EEW_8};
  endfunction

  function issue_disp_t payload();
    issue_disp_t disp;
    disp.tag = tag;
    disp.stag = stag;
    disp.fu = fu;
    disp.evl = VL_W'(evl);
    disp.vstart = VSTART_W'(vstart);
    disp.eew = eew;
    disp.nf_m1 = FIELD_W'(nf - 1);
    disp.masked = masked;
    disp.dst = dst;
    for (int s = 0; s < NUM_SRCS; s++) disp.src[s] = src[s];
    return disp;
  endfunction

  function bit memory();
    return fu == FU_LOAD || fu == FU_STORE;
  endfunction

  // Register count of the operand that sets the steps
  function int shape_count();
    if (dst.kind == DST_STEP) return int'(dst.count);
    for (int s = 0; s < NUM_SRCS; s++) if (src[s].kind inside {SRC_STEP, SRC_WHOLE}) return int'(src[s].count);
    return 0;
  endfunction

  function bit end_dst();
    return dst.kind == DST_END || dst.kind == DST_MASK;
  endfunction

  function string name();
    return $sformatf("#%0d tag %0d %s %s", seq, tag, fu.name(), kind.name());
  endfunction

  function string shape_text();
    string text = $sformatf("eew %0d evl %0d vstart %0d nf %0d%s dst %s v%0d x%0d e%0d", eew_bits(eew), evl, vstart,
                            nf, masked ? " masked" : "", dst.kind.name(), dst.base, 1 << dst.count,
                            eew_bits(dst.eew));
    for (int s = 0; s < NUM_SRCS; s++)
      if (src[s].kind != SRC_NONE)
        text = {text, $sformatf(" src%0d %s v%0d x%0d e%0d", s, src[s].kind.name(), src[s].base, 1 << src[s].count,
                                eew_bits(src[s].eew))};
    if (note != "") text = {text, " (", note, ")"};
    return text;
  endfunction

  // Lanes that hold bits [lo * bits, (hi + 1) * bits) of a register, modulo its width
  static function logic [NUM_LANES-1:0] span_lanes(int lo, int hi, int bits);
    logic [NUM_LANES-1:0] lanes = '0;
    int start = lo * bits;
    int length = (hi + 1 - lo) * bits;
    int first_bit;
    int stop_bit;
    if (length >= VLEN) return '1;
    first_bit = start % VLEN;
    stop_bit = first_bit + length;
    for (int l = 0; l < NUM_LANES; l++) begin
      int lane_lo = l * LANE_BITS;
      int lane_hi = lane_lo + LANE_BITS;
      if (first_bit < lane_hi && stop_bit > lane_lo) lanes[l] = 1'b1;
      if (stop_bit > VLEN && stop_bit - VLEN > lane_lo) lanes[l] = 1'b1;
    end
    return lanes;
  endfunction

  static function vreg_t wrap_reg(int base, int offset);
    return vreg_t'((base + (offset % GROUP_REGS)) % NUM_REGS);
  endfunction

  // Registers an operand declares: nf*G for a field of a segment, else G
  function int declared_regs(int count, bit per_step);
    return per_step && nf > 1 ? nf << count : 1 << count;
  endfunction

  // Work out the steps, reads and error class of the shape
  function void build();
    int last_group;
    int offsets_ok = 1;
    int runs_past = 0;
    int aligned = 1;
    int index_regs;
    bit index_past;
    elems = reg_elems(eew);
    steps.delete();
    reads.delete();
    malformed_write = '0;
    malformed_read = '0;
    groups = 0;
    first_group = vstart / elems;
    if (vstart < evl) begin
      last_group = (evl - 1) / elems;
      groups = last_group - first_group + 1;
    end

    // Alignment and extent of every operand
    if (dst.kind != DST_NONE) begin
      if ((int'(dst.base) % (1 << dst.count)) != 0) aligned = 0;
      if (int'(dst.base) + declared_regs(dst.count, dst.kind == DST_STEP) > NUM_REGS) runs_past = 1;
    end
    for (int s = 0; s < NUM_SRCS; s++)
      if (src[s].kind != SRC_NONE) begin
        if ((int'(src[s].base) % (1 << src[s].count)) != 0) aligned = 0;
        if (int'(src[s].base) + declared_regs(src[s].count, src[s].kind == SRC_STEP) > NUM_REGS) runs_past = 1;
      end

    // Register offsets of every step before the modulo
    for (int g = first_group; g < first_group + groups; g++)
      for (int f = 0; f < nf; f++) begin
        if (dst.kind == DST_STEP && (f << dst.count) + g >= GROUP_REGS) offsets_ok = 0;
        for (int s = 0; s < NUM_SRCS; s++)
          case (src[s].kind)
            SRC_STEP: if ((f << src[s].count) + g >= GROUP_REGS) offsets_ok = 0;
            SRC_HALF: if ((g >> 1) >= GROUP_REGS) offsets_ok = 0;
            SRC_DOUBLE: if (2 * g + 1 >= GROUP_REGS) offsets_ok = 0;
            default: ;
          endcase
      end
    // Index range over more than eight registers, or past index group 7
    index_regs = 0;
    index_past = 0;
    if (vstart < evl)
      for (int s = 0; s < NUM_SRCS; s++)
        if (src[s].kind == SRC_INDEX) begin
          int index_elems = reg_elems(src[s].eew);
          index_regs = (evl - 1) / index_elems - vstart / index_elems + 1;
          index_past = (evl - 1) / index_elems >= GROUP_REGS;
          break;
        end
    malformed = !offsets_ok || groups > MAX_GROUPS || index_regs > GROUP_REGS || index_past;
    well_formed = aligned && !runs_past && !malformed;

    // A malformed range ends at group 7 and is empty when it starts above it
    if (malformed && groups > 0) groups = max2(0, min2(first_group + groups, MAX_GROUPS) - first_group);

    // Steps in group-major order
    for (int g = first_group; g < first_group + groups; g++)
      for (int f = 0; f < nf; f++) begin
        issue_ref_step_t step;
        bit first = g == first_group && f == 0;
        int lo = max2(vstart, g * elems);
        int hi = min2(evl, (g + 1) * elems) - 1;
        step.group = g;
        step.field = f;
        step.elem_lo = lo;
        step.elem_hi = hi;
        step.first = first;
        step.last = g == first_group + groups - 1 && f == nf - 1;
        step.read_regs = '0;
        step.write_regs = '0;
        step.lanes = '0;

        // Destination
        case (dst.kind)
          DST_STEP: begin
            step.dst_reg = wrap_reg(dst.base, (f << dst.count) + g);
            step.write_regs = reg_bit(step.dst_reg);
            step.lanes |= span_lanes(lo, hi, eew_bits(dst.eew));
          end
          DST_MASK: begin
            step.dst_reg = dst.base;
            step.write_regs = reg_bit(dst.base);
            step.lanes |= span_lanes(lo, hi, 1);
          end
          DST_END: begin
            step.dst_reg = dst.base;
            step.write_regs = reg_bit(dst.base);
            step.lanes[0] = 1'b1;
          end
          default: step.dst_reg = dst.base;
        endcase

        // Sources
        for (int s = 0; s < NUM_SRCS; s++) begin
          step.src_reg[s] = src[s].base;
          case (src[s].kind)
            SRC_STEP: begin
              step.src_reg[s] = wrap_reg(src[s].base, (f << src[s].count) + g);
              step.read_regs |= reg_bit(step.src_reg[s]);
              step.lanes |= span_lanes(lo, hi, eew_bits(src[s].eew));
            end
            SRC_HALF: begin
              step.src_reg[s] = wrap_reg(src[s].base, g >> 1);
              step.read_regs |= reg_bit(step.src_reg[s]);
              step.lanes |= span_lanes(lo, hi, eew_bits(src[s].eew));
            end
            SRC_DOUBLE: begin
              step.src_reg[s] = wrap_reg(src[s].base, 2 * g);
              step.read_regs |= reg_bit(step.src_reg[s]) | reg_bit(wrap_reg(src[s].base, 2 * g + 1));
              step.lanes |= span_lanes(lo, hi, eew_bits(src[s].eew));
            end
            SRC_WHOLE: begin
              for (int r = 0; r < (1 << src[s].count); r++) step.read_regs |= reg_bit(src[s].base + r);
              step.lanes = '1;
            end
            SRC_FIRST: begin
              if (first) begin
                step.read_regs |= reg_bit(src[s].base);
                step.lanes[0] = 1'b1;
              end
            end
            default: ;
          endcase
        end
        if (masked) begin
          step.read_regs |= reg_bit(0);
          step.lanes |= span_lanes(lo, hi, 1);
        end
        if (fu == FU_PERM) step.lanes = '1;
        steps.push_back(step);
      end

    // A malformed shape holds all eight offsets of its step destination until it is freed, and of
    // each per-step or whole-group source until its last step is taken
    if (malformed && groups > 0) begin
      if (dst.kind == DST_STEP) for (int o = 0; o < GROUP_REGS; o++) malformed_write |= reg_bit(dst.base + o);
      for (int s = 0; s < NUM_SRCS; s++)
        if (src[s].kind inside {SRC_STEP, SRC_HALF, SRC_DOUBLE, SRC_WHOLE})
          for (int o = 0; o < GROUP_REGS; o++) malformed_read |= reg_bit(src[s].base + o);
    end

    // Operand reads of a memory instruction
    if (memory() && groups > 0) begin
      if (masked) reads.push_back(vreg_t'(0));
      for (int s = 0; s < NUM_SRCS; s++)
        if (src[s].kind == SRC_INDEX) begin
          int index_elems = reg_elems(src[s].eew);
          int first = vstart / index_elems;
          int last = min2((evl - 1) / index_elems, first + GROUP_REGS - 1);

          // Wrap a malformed range's index offset modulo 8 like the other offsets. A well-formed
          // range reads base + k even when it starts above its first register.
          for (int k = first; k <= last; k++)
            reads.push_back(malformed ? wrap_reg(src[s].base, k) : vreg_t'((int'(src[s].base) + k) % NUM_REGS));
          break;
        end
    end

    // Block and FU state
    end_step = steps.size();
    accept = 0;
    next_read = 0;
    write_left = '0;
    foreach (steps[i]) write_left |= steps[i].write_regs;
    refresh_reads();
    taken.delete();
    reported.delete();
    report_cycle.delete();
    foreach (steps[i]) begin
      taken.push_back(1'b0);
      reported.push_back(1'b0);
      report_cycle.push_back(NEVER);
    end
  endfunction

  // Registers read by the steps not yet taken or dropped
  function void refresh_reads();
    read_steps = '0;
    for (int i = accept; i < end_step; i++) read_steps |= steps[i].read_regs;
  endfunction

  // First element of a step's group, which a stop compares with
  function int group_start(int index);
    return steps[index].group * elems;
  endfunction

  // Steps of the groups that start below a stop
  function int steps_below(int stop);
    int count = 0;
    foreach (steps[i]) if (group_start(i) < stop) count = i + 1;
    return count;
  endfunction

  // Dead for the block in cycle t: a notice before t removed it
  function bit dead(int t);
    return reset_lost || kill_cycle < t || free_cycle < t || drop_cycle < t;
  endfunction

  function int gone_cycle();
    return min2(kill_cycle, min2(free_cycle, drop_cycle));
  endfunction

  // An overflowing instruction makes no reads and keeps every operand register until it is freed
  function reg_mask_t operand_reads_left();
    reg_mask_t mask = '0;
    for (int j = overflow ? 0 : next_read; j < reads.size(); j++) mask |= reg_bit(reads[j]);
    return mask;
  endfunction

  // W and R as the scoreboard sees them in the current cycle
  function reg_mask_t write_set();
    return write_left | malformed_write;
  endfunction

  function reg_mask_t read_set();
    return read_steps | operand_reads_left() | (accept < end_step ? malformed_read : '0);
  endfunction

  // Every report that the VCU waits for has arrived
  function bit owed_done(int stop);
    int last = steps_below(stop);
    if (end_dst()) return last == 0 || end_reported;
    for (int i = 0; i < last; i++) if (!reported[i]) return 1'b0;
    return 1'b1;
  endfunction
endclass
