// Dispatch source

class issue_source;
  issue_knobs knobs;

  function new(issue_knobs knobs);
    this.knobs = knobs;
  endfunction

  // Registers of a group, as a mask
  static function reg_mask_t group_regs(int base, int count_regs);
    reg_mask_t mask = '0;
    for (int r = 0; r < count_regs; r++) mask |= reg_bit(base + r);
    return mask;
  endfunction

  static function int emul_count(int emul_log2);
    return emul_log2 > 0 ? emul_log2 : 0;
  endfunction

  // Aligned base of a group of regs registers inside the register window of the knobs
  function int pick_base(int regs);
    int lo = 0;
    int span = NUM_REGS;
    case (knobs.reg_window)
      0: span = 8;
      1: span = 16;
      default: span = NUM_REGS;
    endcase
    if (span < regs) span = regs;
    if (span < NUM_REGS) lo = urange(0, (NUM_REGS - span) / 8) * 8;
    return lo + urange(0, span / regs - 1) * regs;
  endfunction

  function issue_src_t make_src(src_use_e kind, int base, int count, eew_e eew);
    issue_src_t s;
    s.kind = kind;
    s.base = vreg_t'(base);
    s.count = COUNT_W'(count);
    s.eew = eew;
    return s;
  endfunction

  function issue_dst_t make_dst(dst_use_e kind, int base, int count, eew_e eew);
    issue_dst_t d;
    d.kind = kind;
    d.base = vreg_t'(base);
    d.count = COUNT_W'(count);
    d.eew = eew;
    return d;
  endfunction

  // Length and vstart inside VLMAX elements
  function void pick_lengths(issue_instr instr, int vlmax, bit vstart_zero = 1'b0);
    if (chance(int'(knobs.empty_pct))) instr.evl = 0;
    else if (chance(int'(knobs.short_pct))) instr.evl = urange(1, min2(vlmax, 12));
    else instr.evl = urange(max2(1, vlmax / 2), vlmax);
    instr.vstart = 0;
    if (!vstart_zero && chance(int'(knobs.vstart_pct)))
      instr.vstart = chance(15) ? urange(instr.evl, min2(255, instr.evl + 8)) : urange(0, max2(0, instr.evl - 1));
  endfunction

  function issue_kind_e pick_kind();
    int weights[6] = '{int'(knobs.weight_arith), int'(knobs.weight_width), int'(knobs.weight_perm),
                       int'(knobs.weight_end), int'(knobs.weight_load), int'(knobs.weight_store)};
    int total = 0;
    int pick;
    foreach (weights[i]) total += weights[i];
    pick = urange(0, total - 1);
    for (int i = 0; i < 6; i++) begin
      if (pick < weights[i]) begin
        case (i)
          0: return chance(20) ? KIND_SPLAT : chance(25) ? KIND_MULADD : chance(15) ? KIND_MOVE_WHOLE : KIND_ARITH;
          1: return chance(34) ? KIND_WIDEN : chance(50) ? KIND_WIDEN_WIDE : KIND_NARROW;
          2: return chance(40) ? KIND_GATHER : chance(50) ? KIND_SLIDE : KIND_COMPRESS;
          3: return chance(40) ? KIND_REDUCE : chance(70) ? KIND_COMPARE : KIND_SCALAR;
          4: return chance(35) ? KIND_LOAD_INDEX : KIND_LOAD;
          default: return chance(35) ? KIND_STORE_INDEX : KIND_STORE;
        endcase
      end
      pick -= weights[i];
    end
    return KIND_ARITH;
  endfunction

  // Random well-formed instruction of a random kind
  function issue_instr make_random();
    issue_instr instr;
    for (int tries = 0; tries < 50; tries++) begin
      instr = make_kind(pick_kind());
      if (instr != null) return instr;
    end
    return make_kind(KIND_ARITH);
  endfunction

  // Shape that breaks a register rule, or a well-formed one whose index reads wrap modulo eight
  function issue_instr make_odd();
    for (int tries = 0; tries < 200; tries++) begin
      issue_instr instr = make_odd_variant(urange(0, 5));
      if (instr == null) continue;
      instr.kind = KIND_DIRECTED;
      instr.build();
      if (instr.steps.size() == 0) continue;
      if (instr.well_formed && (instr.note != "index wrap" || !clean_writes(instr))) continue;
      return instr;
    end
    return make_random();
  endfunction

  // No two steps of the shape write one register
  static function bit clean_writes(issue_instr instr);
    reg_mask_t seen = '0;
    foreach (instr.steps[i]) begin
      if ((seen & instr.steps[i].write_regs) != '0 && instr.dst.kind == DST_STEP) return 1'b0;
      seen |= instr.steps[i].write_regs;
    end
    return 1'b1;
  endfunction

  function issue_instr make_odd_variant(int variant);
    issue_instr instr = new();
    eew_e eew = eew_e'(urange(0, 3));
    int elems = reg_elems(eew);
    instr.masked = chance(int'(knobs.masked_pct));
    case (variant)
      // More than eight groups, cut to the first eight
      0: begin
        issue_kind_e kind = chance(50) ? KIND_ARITH : chance(50) ? KIND_LOAD : KIND_STORE;
        instr = make_kind(kind);
        if (instr == null) return null;
        instr.eew = eew_e'(urange(1, 3));
        elems = reg_elems(instr.eew);
        instr.evl = urange(8 * elems + 1, min2(MAX_ELEMS, 14 * elems));
        instr.vstart = chance(30) ? urange(0, 2 * elems) : 0;
        instr.note = "more than eight groups";
      end
      // Segment fields whose offsets pass eight registers
      1: begin
        int count = urange(1, 2);
        instr.fu = chance(50) ? FU_LOAD : FU_STORE;
        instr.eew = eew;
        instr.nf = urange((8 >> count) + 1, 8);
        instr.evl = urange(1, elems << count);
        instr.vstart = chance(20) ? urange(0, instr.evl - 1) : 0;
        if (instr.fu == FU_LOAD) instr.dst = make_dst(DST_STEP, pick_base(1 << count), count, eew);
        else instr.src[urange(0, 2)] = make_src(SRC_STEP, pick_base(1 << count), count, eew);
        instr.masked = instr.masked && instr.fu == FU_STORE;
        instr.note = "segment offsets past eight";
      end
      // Narrowing source over more than four groups
      2: begin
        if (eew == EEW_64) eew = EEW_32;
        elems = reg_elems(eew);
        instr.fu = chance(50) ? FU_ALU : FU_MAC;
        instr.eew = eew;
        instr.dst = make_dst(DST_STEP, 8 * urange(1, 3), 3, eew);
        instr.src[urange(0, 2)] = make_src(SRC_DOUBLE, 8 * urange(1, 3), 3, eew_e'(int'(eew) + 1));
        instr.evl = urange(4 * elems + 1, min2(MAX_ELEMS, 8 * elems));
        instr.note = "double source past eight";
      end
      // Base off its group alignment
      3: begin
        instr = make_kind(pick_kind());
        if (instr == null || instr.shape_count() == 0) return null;
        if (instr.dst.kind == DST_STEP) instr.dst.base = vreg_t'(instr.dst.base + urange(1, (1 << instr.dst.count) - 1));
        else foreach (instr.src[s])
          if (instr.src[s].kind inside {SRC_STEP, SRC_WHOLE} && instr.src[s].count > 0) begin
            instr.src[s].base = vreg_t'(instr.src[s].base + 1);
            break;
          end
        instr.note = "misaligned";
      end
      // Aligned group or segment that runs past v31
      4: begin
        instr = make_kind(chance(50) ? KIND_LOAD : KIND_STORE);
        if (instr == null || instr.shape_count() == 0 && instr.nf == 1) return null;
        begin
          int regs = instr.nf << instr.shape_count();
          int base = NUM_REGS - (1 << instr.shape_count()) * urange(1, max2(1, instr.nf - 1));
          if (base + regs <= NUM_REGS) return null;
          if (instr.dst.kind == DST_STEP) instr.dst.base = vreg_t'(base);
          else foreach (instr.src[s]) if (instr.src[s].kind == SRC_STEP) instr.src[s].base = vreg_t'(base);
        end
        instr.note = "past v31";
      end
      // Index reads that wrap inside eight registers
      default: begin
        instr.fu = chance(50) ? FU_LOAD : FU_STORE;
        instr.eew = EEW_8;
        instr.evl = urange(33, MAX_ELEMS);
        instr.vstart = chance(20) ? urange(0, 40) : 0;
        if (instr.fu == FU_LOAD) instr.dst = make_dst(DST_STEP, 8, 3, EEW_8);
        else instr.src[0] = make_src(SRC_STEP, 8, 3, EEW_8);
        instr.src[2] = make_src(SRC_INDEX, 16, 3, eew_e'(urange(2, 3)));
        instr.masked = chance(50);
        instr.note = "index wrap";
      end
    endcase
    return instr;
  endfunction

  // Random well-formed instruction of one kind, or null when the draw breaks a register rule
  function issue_instr make_kind(issue_kind_e kind);
    issue_instr instr = new();
    int sew = urange(0, 3);
    int lmul = urange(-3, 3);
    int vlmax;
    int g_log2;
    reg_mask_t dst_regs;
    reg_mask_t index_regs;
    int slots[NUM_SRCS] = '{0, 1, 2};
    issue_src_t sources[$];

    // SEW at most LMUL times 64
    while (sew > 3 + lmul) sew--;
    if (sew < 0) begin
      sew = 0;
      lmul = -3;
    end
    instr.kind = kind;
    vlmax = lmul >= 0 ? (VLEN << lmul) / (8 << sew) : (VLEN >> -lmul) / (8 << sew);
    g_log2 = emul_count(lmul);
    instr.masked = chance(int'(knobs.masked_pct));
    case (kind)
      KIND_ARITH, KIND_MULADD, KIND_SPLAT: begin
        int base = pick_base(1 << g_log2);
        instr.fu = chance(50) ? FU_MAC : FU_ALU;
        instr.eew = eew_e'(sew);
        instr.dst = make_dst(DST_STEP, base, g_log2, eew_e'(sew));
        if (kind != KIND_SPLAT) begin
          sources.push_back(make_src(SRC_STEP, pick_base(1 << g_log2), g_log2, eew_e'(sew)));
          if (chance(60)) sources.push_back(make_src(SRC_STEP, pick_base(1 << g_log2), g_log2, eew_e'(sew)));
        end
        if (kind == KIND_MULADD) begin
          instr.fu = FU_MAC;
          sources.push_back(make_src(SRC_STEP, base, g_log2, eew_e'(sew)));
        end
        pick_lengths(instr, vlmax);
      end
      KIND_MOVE_WHOLE: begin
        int nr_log2 = urange(0, 3);
        instr.fu = FU_ALU;
        instr.eew = eew_e'(sew);
        instr.masked = 1'b0;
        instr.dst = make_dst(DST_STEP, pick_base(1 << nr_log2), nr_log2, eew_e'(sew));
        sources.push_back(make_src(SRC_STEP, pick_base(1 << nr_log2), nr_log2, eew_e'(sew)));
        instr.evl = (VLEN << nr_log2) / (8 << sew);
        instr.vstart = chance(int'(knobs.vstart_pct)) ? urange(0, instr.evl) : 0;
      end
      KIND_WIDEN, KIND_WIDEN_WIDE, KIND_NARROW: begin
        int wide_log2 = emul_count(lmul + 1);
        if (sew == 3 || lmul == 3) return null;
        instr.fu = chance(50) ? FU_MAC : FU_ALU;
        if (kind == KIND_NARROW) begin
          instr.eew = eew_e'(sew);
          instr.dst = make_dst(DST_STEP, pick_base(1 << g_log2), g_log2, eew_e'(sew));
          if (lmul + 1 >= 1)
            sources.push_back(make_src(SRC_DOUBLE, pick_base(1 << wide_log2), wide_log2, eew_e'(sew + 1)));
          else sources.push_back(make_src(SRC_STEP, pick_base(1), 0, eew_e'(sew + 1)));
          if (chance(50)) sources.push_back(make_src(SRC_STEP, pick_base(1 << g_log2), g_log2, eew_e'(sew)));
        end else begin
          instr.eew = eew_e'(sew + 1);
          instr.dst = make_dst(DST_STEP, pick_base(1 << wide_log2), wide_log2, eew_e'(sew + 1));
          sources.push_back(make_src(SRC_HALF, pick_base(1 << g_log2), g_log2, eew_e'(sew)));
          if (kind == KIND_WIDEN_WIDE)
            sources.push_back(make_src(SRC_STEP, pick_base(1 << wide_log2), wide_log2, eew_e'(sew + 1)));
          else if (chance(70)) sources.push_back(make_src(SRC_HALF, pick_base(1 << g_log2), g_log2, eew_e'(sew)));
        end
        pick_lengths(instr, vlmax);
      end
      KIND_GATHER, KIND_SLIDE, KIND_COMPRESS: begin
        int base = pick_base(1 << g_log2);
        instr.fu = FU_PERM;
        instr.eew = eew_e'(sew);
        instr.dst = make_dst(DST_STEP, base, g_log2, eew_e'(sew));
        sources.push_back(make_src(SRC_WHOLE, pick_base(1 << g_log2), g_log2, eew_e'(sew)));
        case (kind)
          KIND_GATHER: sources.push_back(make_src(SRC_STEP, pick_base(1 << g_log2), g_log2, eew_e'(sew)));
          KIND_SLIDE: if (chance(50)) sources.push_back(make_src(SRC_STEP, base, g_log2, eew_e'(sew)));
          default: begin
            instr.masked = 1'b0;
            sources.push_back(make_src(SRC_WHOLE, pick_base(1), 0, EEW_8));
          end
        endcase
        pick_lengths(instr, vlmax, kind == KIND_COMPRESS);
      end
      KIND_REDUCE: begin
        int wide = sew < 3 && chance(30);
        instr.fu = FU_PERM;
        instr.eew = eew_e'(sew);
        instr.dst = make_dst(DST_END, pick_base(1), 0, eew_e'(sew + wide));
        sources.push_back(make_src(SRC_STEP, pick_base(1 << g_log2), g_log2, eew_e'(sew)));
        sources.push_back(make_src(SRC_FIRST, pick_base(1), 0, eew_e'(sew + wide)));
        pick_lengths(instr, vlmax, 1'b1);
      end
      KIND_COMPARE: begin
        instr.fu = FU_ALU;
        instr.eew = eew_e'(sew);
        instr.dst = make_dst(DST_MASK, pick_base(1), 0, eew_e'(urange(0, 3)));
        sources.push_back(make_src(SRC_STEP, pick_base(1 << g_log2), g_log2, eew_e'(sew)));
        if (chance(60)) sources.push_back(make_src(SRC_STEP, pick_base(1 << g_log2), g_log2, eew_e'(sew)));
        pick_lengths(instr, vlmax);
      end
      KIND_SCALAR: begin
        instr.fu = chance(50) ? FU_ALU : FU_MAC;
        instr.eew = eew_e'(sew);
        if (chance(50)) sources.push_back(make_src(SRC_FIRST, pick_base(1 << g_log2), g_log2, eew_e'(sew)));
        else sources.push_back(make_src(SRC_STEP, pick_base(1 << g_log2), g_log2, eew_e'(sew)));
        pick_lengths(instr, vlmax);
      end
      KIND_LOAD, KIND_STORE: begin
        int data = urange(0, 3);
        int emul = lmul + data - sew;
        int base;
        int field_log2;
        if (emul > 3 || emul < -3) return null;
        field_log2 = emul_count(emul);
        instr.fu = kind == KIND_LOAD ? FU_LOAD : FU_STORE;
        instr.eew = eew_e'(data);
        if (chance(int'(knobs.segment_pct)) && field_log2 < 3) instr.nf = urange(2, 8 >> field_log2);
        vlmax = emul >= 0 ? (VLEN << emul) / (8 << data) : (VLEN >> -emul) / (8 << data);
        base = pick_base(1 << field_log2);
        if (base + (instr.nf << field_log2) > NUM_REGS) base = NUM_REGS - (instr.nf << field_log2);
        base -= base % (1 << field_log2);
        if (kind == KIND_LOAD) instr.dst = make_dst(DST_STEP, base, field_log2, eew_e'(data));
        else sources.push_back(make_src(SRC_STEP, base, field_log2, eew_e'(data)));
        dst_regs = group_regs(base, instr.nf << field_log2);
        pick_lengths(instr, vlmax);
      end
      KIND_LOAD_INDEX, KIND_STORE_INDEX: begin
        int index = urange(0, 3);
        int index_emul = lmul + index - sew;
        int index_log2;
        int base;
        int index_base;
        if (index_emul > 3 || index_emul < -3) return null;
        index_log2 = emul_count(index_emul);
        instr.fu = kind == KIND_LOAD_INDEX ? FU_LOAD : FU_STORE;
        instr.eew = eew_e'(sew);
        if (chance(int'(knobs.segment_pct)) && g_log2 < 3) instr.nf = urange(2, 8 >> g_log2);
        base = pick_base(1 << g_log2);
        if (base + (instr.nf << g_log2) > NUM_REGS) base = NUM_REGS - (instr.nf << g_log2);
        base -= base % (1 << g_log2);
        if (kind == KIND_LOAD_INDEX) instr.dst = make_dst(DST_STEP, base, g_log2, eew_e'(sew));
        else sources.push_back(make_src(SRC_STEP, base, g_log2, eew_e'(sew)));
        dst_regs = group_regs(base, instr.nf << g_log2);
        index_base = pick_base(1 << index_log2);
        index_regs = group_regs(index_base, 1 << index_log2);
        if (kind == KIND_LOAD_INDEX && (index_regs & dst_regs) != '0) return null;
        sources.push_back(make_src(SRC_INDEX, index_base, index_log2, eew_e'(index)));
        pick_lengths(instr, vlmax);
      end
      default: return null;
    endcase

    // A masked instruction never writes v0
    if (instr.masked) begin
      if (instr.dst.kind != DST_NONE
          && (group_regs(instr.dst.base, instr.dst.kind == DST_STEP ? instr.nf << instr.dst.count : 1) & reg_bit(0)) != '0)
        instr.masked = 1'b0;
    end

    // Sources in any slot order
    slots.shuffle();
    foreach (sources[i]) instr.src[slots[i]] = sources[i];
    instr.build();
    if (!instr.well_formed) return null;
    return instr;
  endfunction
endclass
