// Program generator

typedef struct {
  int base;
  int count;
} sys_group_t;

class sys_gen;
  sys_vinstr ops[$];

  // Strip shape
  eew_e sew = EEW_32;
  int lmul;
  int vl = 8;

  // Recent destinations and sources
  sys_group_t written[$];
  sys_group_t read_from[$];
  int recent_pct = 75;
  int war_pct = 20;

  // Memory region
  logic [VA_W-1:0] region = 64'h4000_0000;
  int region_pages = 4;

  int masked_pct = 20;
  int short_vl_pct = 30;
  bit mask_ready;

  // Memory mode weights
  int unit_weight = 4;
  int strided_weight = 2;
  int indexed_weight = 2;
  int fof_weight = 0;
  int whole_weight = 1;
  int mask_mode_weight = 1;
  int segment_pct = 20;

  // Page-crossing unit-stride accesses
  int cross_pct;

  // Faulting page past the region for trims
  bit trim_page;
  int trim_pct;

  function void strip(eew_e s, int l, int v = -1);
    sew = s;
    lmul = l;
    vl = v >= 0 ? v : pick_vl(vlmax_at(s, l));
  endfunction

  function void random_strip(int highest = 3);
    eew_e s = eew_e'(urange(0, 3));
    int l = chance(25) ? -urange(1, 3) : urange(0, highest);
    strip(s, l);
  endfunction

  function int pick_vl(int vlmax);
    if (chance(short_vl_pct)) return urange(1, min2(vlmax, 5));
    if (chance(40)) return vlmax;
    return urange(1, vlmax);
  endfunction

  static function bit overlaps(sys_group_t a, sys_group_t b);
    return a.base < b.base + b.count && b.base < a.base + a.count;
  endfunction

  function bit clashes(sys_group_t g, sys_group_t avoid[$]);
    foreach (avoid[i]) if (overlaps(g, avoid[i])) return 1'b1;
    return 1'b0;
  endfunction

  // Pick an aligned register group, mostly near recent ones
  function sys_group_t pick(int regs, bit source, sys_group_t avoid[$], bit allow_v0 = 1'b0);
    sys_group_t g;
    g.count = regs;
    for (int attempt = 0; attempt < 200; attempt++) begin
      sys_group_t hint;
      bit hinted = 1'b0;
      if (source && written.size() > 0 && chance(recent_pct)) begin
        hint = written[written.size() - 1 - urange(0, min2(written.size(), 3) - 1)];
        hinted = 1'b1;
      end else if (!source && read_from.size() > 0 && chance(war_pct)) begin
        hint = read_from[read_from.size() - 1 - urange(0, min2(read_from.size(), 4) - 1)];
        hinted = 1'b1;
      end else if (!source && written.size() > 0 && chance(war_pct)) begin
        hint = written[written.size() - 1 - urange(0, min2(written.size(), 4) - 1)];
        hinted = 1'b1;
      end
      if (hinted) g.base = ((hint.base + urange(0, hint.count - 1)) / regs) * regs;
      else g.base = urange(0, SYS_REGS / regs - 1) * regs;
      if (g.base + regs > SYS_REGS) continue;
      if (g.base == 0 && !allow_v0) continue;
      if (clashes(g, avoid)) continue;
      return g;
    end
    $fatal(1, "TEST FAILED: no register group of %0d registers fits the program", regs);
    return g;
  endfunction

  function void note_write(sys_group_t g);
    written.push_back(g);
    if (written.size() > 8) void'(written.pop_front());
  endfunction

  function void note_read(sys_group_t g);
    read_from.push_back(g);
    if (read_from.size() > 8) void'(read_from.pop_front());
  endfunction

  function sys_vinstr start(sys_kind_e kind, op_class_e unit);
    sys_vinstr op = new();
    op.kind = kind;
    op.unit = unit;
    op.sew = sew;
    op.lmul = lmul;
    op.vl = vl;
    op.place_slots();
    return op;
  endfunction

  function int regs_of(int l);
    return 1 << max2(0, l);
  endfunction

  function void finish(sys_vinstr op, sys_group_t dst, bit masked_ok);
    op.masked = masked_ok && mask_ready && chance(masked_pct);
    ops.push_back(op);
    if (dst.count > 0) note_write(dst);
  endfunction

  // Element-wise arithmetic
  function sys_vinstr arith(sys_kind_e kind, op_class_e unit);
    sys_vinstr op = start(kind, unit);
    sys_group_t none[$];
    sys_group_t a = pick(regs_of(lmul), 1'b1, none);
    sys_group_t b = pick(regs_of(lmul), 1'b1, none);
    sys_group_t d = pick(regs_of(lmul), 1'b0, none);
    op.vs2 = a.base;
    note_read(a);
    if (kind inside {SYS_VXOR, SYS_VAND}) op.imm = trunc_bits({$urandom(), $urandom()}, eew_bits(sew));
    else begin
      op.vs1 = b.base;
      note_read(b);
    end
    op.vd = d.base;
    finish(op, d, 1'b1);
    return op;
  endfunction

  function sys_vinstr widen(op_class_e unit = FU_ALU);
    sys_vinstr op = start(SYS_VWADD, unit);
    sys_group_t none[$];
    sys_group_t a = pick(regs_of(lmul), 1'b1, none);
    sys_group_t b = pick(regs_of(lmul), 1'b1, none);
    sys_group_t srcs[$] = '{a, b};
    sys_group_t d = pick(regs_of(lmul + 1), 1'b0, srcs);
    op.vs2 = a.base;
    op.vs1 = b.base;
    op.vd = d.base;
    note_read(a);
    note_read(b);
    finish(op, d, 1'b1);
    return op;
  endfunction

  // The issue block's double-width source names base + 2g + 1 even when the source fits one
  // register, so the source of a fractional narrowing takes an even register below v31
  function sys_vinstr narrow(op_class_e unit = FU_ALU);
    sys_vinstr op = start(SYS_VNSRL, unit);
    sys_group_t none[$];
    sys_group_t a = pick(max2(2, regs_of(lmul + 1)), 1'b1, none);
    sys_group_t srcs[$] = '{a};
    sys_group_t d = pick(regs_of(lmul), 1'b0, srcs);
    a.count = regs_of(lmul + 1);
    op.vs2 = a.base;
    op.vd = d.base;
    op.imm = 64'(urange(0, 2 * eew_bits(sew) - 1));
    note_read(a);
    finish(op, d, 1'b1);
    return op;
  endfunction

  function sys_vinstr reduce();
    sys_vinstr op = start(SYS_VREDSUM, FU_PERM);
    sys_group_t none[$];
    sys_group_t a = pick(regs_of(lmul), 1'b1, none);
    sys_group_t srcs[$] = '{a};
    sys_group_t b = pick(1, 1'b1, srcs);
    sys_group_t d;
    srcs.push_back(b);
    d = pick(1, 1'b0, srcs);
    op.vs2 = a.base;
    op.vs1 = b.base;
    op.vd = d.base;
    note_read(a);
    note_read(b);
    finish(op, d, 1'b1);
    return op;
  endfunction

  // Index below VLMAX, then the gather
  function sys_vinstr gather();
    sys_vinstr op;
    sys_vinstr index = arith(SYS_VAND, FU_ALU);
    sys_group_t none[$];
    sys_group_t idx;
    sys_group_t a;
    sys_group_t srcs[$];
    sys_group_t d;
    index.imm = 64'(vlmax_at(sew, lmul) - 1);
    index.masked = 1'b0;
    idx.base = index.vd;
    idx.count = regs_of(lmul);
    op = start(SYS_VRGATHER, FU_PERM);
    srcs.push_back(idx);
    a = pick(regs_of(lmul), 1'b1, none);
    srcs.push_back(a);
    d = pick(regs_of(lmul), 1'b0, srcs);
    op.vs1 = idx.base;
    op.vs2 = a.base;
    op.vd = d.base;
    note_read(a);
    finish(op, d, 1'b1);
    return op;
  endfunction

  function sys_vinstr slide(bit up);
    sys_vinstr op = start(up ? SYS_VSLIDEUP : SYS_VSLIDEDOWN, FU_PERM);
    sys_group_t none[$];
    sys_group_t a = pick(regs_of(lmul), 1'b1, none);
    sys_group_t srcs[$] = '{a};
    sys_group_t d = pick(regs_of(lmul), 1'b0, srcs);
    op.vs2 = a.base;
    op.vd = d.base;
    op.imm = 64'(chance(50) ? urange(0, 3) : urange(0, vlmax_at(sew, lmul)));
    note_read(a);
    finish(op, d, 1'b1);
    return op;
  endfunction

  function sys_vinstr compress();
    sys_vinstr op = start(SYS_VCOMPRESS, FU_PERM);
    sys_group_t none[$];
    sys_group_t a = pick(regs_of(lmul), 1'b1, none);
    sys_group_t m;
    sys_group_t srcs[$] = '{a};
    sys_group_t d;
    m.base = 0;
    m.count = 1;
    if (!mask_ready || chance(40)) m = pick(1, 1'b1, srcs, 1'b1);
    srcs.push_back(m);
    d = pick(regs_of(lmul), 1'b0, srcs);
    op.vs2 = a.base;
    op.vs1 = m.base;
    op.vd = d.base;
    note_read(a);
    note_read(m);
    finish(op, d, 1'b0);
    return op;
  endfunction

  // Compare, into v0 half the time
  function sys_vinstr compare(bit to_v0 = 1'b0);
    sys_vinstr op = start(SYS_VMSLTU, FU_ALU);
    sys_group_t none[$];
    sys_group_t a = pick(regs_of(lmul), 1'b1, none);
    sys_group_t b = pick(regs_of(lmul), 1'b1, none);
    sys_group_t srcs[$] = '{a, b};
    sys_group_t d;
    if (to_v0 || chance(50)) begin
      d.base = 0;
      d.count = 1;
      if (clashes(d, srcs)) d = pick(1, 1'b0, srcs);
    end else begin
      d = pick(1, 1'b0, srcs);
    end
    op.vs2 = a.base;
    op.vs1 = b.base;
    op.vd = d.base;
    note_read(a);
    note_read(b);
    finish(op, d, 1'b0);
    if (op.vd == 0) mask_ready = 1'b1;
    return op;
  endfunction

  function mem_mode_e pick_mode(bit load);
    int total = unit_weight + strided_weight + indexed_weight + (load ? fof_weight : 0) + whole_weight
        + mask_mode_weight;
    int p = urange(0, total - 1);
    if ((p -= unit_weight) < 0) return MEM_UNIT;
    if ((p -= strided_weight) < 0) return MEM_STRIDED;
    if ((p -= indexed_weight) < 0) return MEM_INDEXED;
    if (load && (p -= fof_weight) < 0) return MEM_FOF;
    if ((p -= whole_weight) < 0) return MEM_WHOLE;
    return MEM_MASK;
  endfunction

  // Place a span in the region
  function logic [VA_W-1:0] place_in_region(int span, int align);
    int room = region_pages * 4096 - span;
    return region + VA_W'((urange(0, max2(room, 0)) / align) * align);
  endfunction

  // Load or store, with a vand before it for an index
  function sys_vinstr memory(bit load, mem_mode_e mode, int nf = 1, eew_e index_eew = EEW_8);
    sys_vinstr op = start(load ? SYS_LOAD : SYS_STORE, load ? FU_LOAD : FU_STORE);
    sys_group_t none[$];
    sys_group_t avoid[$];
    sys_group_t d;
    int span;
    op.mode = mode;
    op.nf = nf;
    if (mode == MEM_WHOLE) begin
      op.nf = 1;
      op.whole_regs = 1 << urange(0, 3);
      op.lmul = $clog2(op.whole_regs);
      op.vl = urange(0, 256);
    end
    if (mode == MEM_MASK) begin
      op.nf = 1;
      op.sew = EEW_8;
      op.lmul = 0;
      op.vl = urange(1, 256);
    end
    if (mode == MEM_INDEXED) begin
      sys_vinstr index;
      int index_lmul = lmul + int'(index_eew) - int'(sew);
      eew_e keep_sew = sew;
      int keep_lmul = lmul;
      int limit;
      if (index_lmul > 3 || index_lmul < -3) begin
        index_eew = sew;
        index_lmul = lmul;
      end
      op.idx_eew = index_eew;
      strip(index_eew, index_lmul, vl);
      index = arith(SYS_VAND, FU_ALU);
      index.masked = 1'b0;
      strip(keep_sew, keep_lmul, op.vl);
      limit = min2(region_pages * 4096 - (nf + 64) * op.elem_bytes(), (1 << min2(eew_bits(index_eew), 20)) - 1);
      index.imm = 64'((1 << ($clog2(limit + 2) - 1)) - 1) & ~64'(op.elem_bytes() - 1);
      op.vs2 = index.vd;
      d.base = index.vd;
      d.count = regs_of(index_lmul);
      avoid.push_back(d);
      note_read(d);
      op.base = region + VA_W'(urange(0, 63) * op.elem_bytes());
    end else begin
      int evl = mode == MEM_MASK ? (op.vl + 7) / 8 : mode == MEM_WHOLE ? op.whole_regs * elems_per_group(op.sew) : op.vl;
      span = evl * op.nf * op.elem_bytes();
      if (mode == MEM_STRIDED) begin
        int step = op.nf * op.elem_bytes() * urange(1, 3);
        op.stride = chance(30) ? -VA_W'(step) : VA_W'(step);
        span = max2(evl, 1) * step;
        op.base = place_in_region(span, op.elem_bytes());
        if (op.stride[VA_W-1]) op.base += VA_W'(span - step);
      end else if (mode == MEM_FOF && trim_page && evl > 1 && chance(trim_pct)) begin
        int lead = urange(1, evl - 1) * op.nf * op.elem_bytes();
        op.base = region + VA_W'(region_pages * 4096 - lead);
      end else if (mode inside {MEM_UNIT, MEM_FOF} && evl > 1 && chance(cross_pct)) begin
        int page = urange(1, region_pages - 1);
        int lead = urange(1, evl - 1) * op.nf * op.elem_bytes();
        op.base = region + VA_W'(page * 4096 - lead);
      end else begin
        op.base = place_in_region(span, op.elem_bytes());
      end
    end
    if (chance(masked_pct) && mask_ready && !(mode inside {MEM_WHOLE, MEM_MASK})) op.masked = 1'b1;
    d = pick(op.nf * regs_of(op.lmul), !load, avoid, load && mode == MEM_MASK);
    op.vd = d.base;
    ops.push_back(op);
    if (load) note_write(d);
    else note_read(d);
    if (load && d.base == 0) mask_ready = 1'b1;
    return op;
  endfunction

  // Pick a field count that fits
  function int pick_nf();
    int most = 8 / regs_of(lmul);
    if (most < 2 || !chance(segment_pct)) return 1;
    return urange(2, most);
  endfunction

  function sys_vinstr any_memory(bit load);
    mem_mode_e mode = pick_mode(load);
    int nf = mode inside {MEM_WHOLE, MEM_MASK} ? 1 : pick_nf();
    return memory(load, mode, nf, eew_e'(urange(0, 3)));
  endfunction
endclass
