// Vector instructions with registers and data

typedef enum int {
  SYS_VADD,
  SYS_VXOR,
  SYS_VAND,
  SYS_VMUL,
  SYS_VMACC,
  SYS_VWADD,
  SYS_VNSRL,
  SYS_VREDSUM,
  SYS_VRGATHER,
  SYS_VSLIDEUP,
  SYS_VSLIDEDOWN,
  SYS_VCOMPRESS,
  SYS_VMSLTU,
  SYS_LOAD,
  SYS_STORE
} sys_kind_e;

// Operand roles
typedef enum int {
  ROLE_VS1 = 0,
  ROLE_VS2 = 1,
  ROLE_VD = 2
} sys_role_e;

function automatic int eew_bits(eew_e eew);
  return 8 << int'(eew);
endfunction

// VLMAX at an EEW and log2 LMUL
function automatic int vlmax_at(eew_e eew, int lmul);
  int elems = elems_per_group(eew);
  if (lmul >= 0) return min2(MAX_ELEMS, elems << lmul);
  return max2(1, elems >> -lmul);
endfunction

function automatic logic [63:0] trunc_bits(logic [63:0] value, int bits);
  return bits >= 64 ? value : value & ((64'd1 << bits) - 64'd1);
endfunction

function automatic logic [63:0] sext_bits(logic [63:0] value, int bits);
  if (bits >= 64 || !value[bits-1]) return trunc_bits(value, bits);
  return value | ~((64'd1 << bits) - 64'd1);
endfunction

// Element result, from vs2 (a), vs1 or the scalar (b) and the old vd (c)
function automatic logic [63:0] sys_calc(sys_kind_e kind, eew_e sew, logic [63:0] a, logic [63:0] b,
                                         logic [63:0] c);
  int bits = eew_bits(sew);
  case (kind)
    SYS_VADD: return trunc_bits(a + b, bits);
    SYS_VXOR: return trunc_bits(a ^ b, bits);
    SYS_VAND: return trunc_bits(a & b, bits);
    SYS_VMUL: return trunc_bits(a * b, bits);
    SYS_VMACC: return trunc_bits(c + a * b, bits);
    SYS_VWADD: return trunc_bits(sext_bits(a, bits) + sext_bits(b, bits), 2 * bits);
    SYS_VNSRL: return trunc_bits(trunc_bits(a, 2 * bits) >> (b % (2 * bits)), bits);
    SYS_VMSLTU: return 64'(trunc_bits(a, bits) < trunc_bits(b, bits));
    default: return '0;
  endcase
endfunction

class sys_vinstr;
  static int next_id;
  int id;
  sys_kind_e kind = SYS_VADD;
  op_class_e unit = FU_ALU;

  // SEW and log2 LMUL, the data EEW and EMUL for a memory access
  eew_e sew = EEW_32;
  int lmul;
  int vl;
  int vstart;
  bit masked;
  int vd;
  int vs1 = -1;
  int vs2 = -1;
  logic [63:0] imm = '0;

  // Memory access
  mem_mode_e mode = MEM_UNIT;
  int nf = 1;
  eew_e idx_eew = EEW_8;
  int whole_regs;
  logic [VA_W-1:0] base = '0;
  logic [VA_W-1:0] stride = '0;

  // Source slot of each role
  int slot[3] = '{-1, -1, -1};

  function new();
    id = next_id++;
  endfunction

  function bit is_memory();
    return kind inside {SYS_LOAD, SYS_STORE};
  endfunction

  function bit single_group();
    return kind inside {SYS_VREDSUM, SYS_VMSLTU};
  endfunction

  function bit no_stop();
    return kind inside {SYS_VREDSUM, SYS_VCOMPRESS};
  endfunction

  function bit segment();
    return is_memory() && !(mode inside {MEM_WHOLE, MEM_MASK}) && nf > 1;
  endfunction

  // Operand widths
  function eew_e dst_eew();
    if (kind == SYS_VWADD) return eew_e'(int'(sew) + 1);
    return sew;
  endfunction

  function eew_e vs2_eew();
    if (kind == SYS_VNSRL) return eew_e'(int'(sew) + 1);
    if (is_memory() && mode == MEM_INDEXED) return idx_eew;
    return sew;
  endfunction

  // Step EEW, which is SEW for a destination written at the end
  function eew_e step_eew();
    return dst_eew();
  endfunction

  // Log2 of an operand group's registers
  function int regs_log2(eew_e eew);
    if (is_memory() && mode == MEM_WHOLE) return $clog2(whole_regs);
    if (is_memory() && mode == MEM_MASK) return 0;
    return lmul + int'(eew) - int'(sew);
  endfunction

  function int regs_of(eew_e eew);
    return 1 << max2(0, regs_log2(eew));
  endfunction

  function int vlmax();
    return vlmax_at(sew, lmul);
  endfunction

  // Destination registers of every field
  function int dst_regs();
    if (single_group()) return 1;
    return nf * regs_of(dst_eew());
  endfunction

  function int elem_bytes();
    return 1 << int'(sew);
  endfunction

  // Address of field f of element i
  function logic [VA_W-1:0] addr(int i, int f, logic [63:0] index = '0);
    case (mode)
      MEM_STRIDED: return base + stride * VA_W'(i) + VA_W'(f * elem_bytes());
      MEM_INDEXED: return base + index + VA_W'(f * elem_bytes());
      MEM_WHOLE, MEM_MASK: return base + VA_W'(i * elem_bytes());
      default: return base + VA_W'((i * nf + f) * elem_bytes());
    endcase
  endfunction

  // Dispatch fields for the VCU
  function avc_instr make_instr();
    avc_instr instr = new();
    instr.op_class = unit;
    instr.eew = dst_eew();
    instr.src_eew = vs2_eew() > sew ? vs2_eew() : sew;
    instr.idx_eew = instr.eew;
    instr.vl = vl;
    instr.vstart = vstart;
    instr.group_mode = single_group() ? GRP_SINGLE : GRP_RANGE;
    instr.no_stop = no_stop();
    if (is_memory()) begin
      instr.mem_mode = mode;
      instr.eew = mode == MEM_MASK ? EEW_8 : sew;
      instr.src_eew = instr.eew;
      instr.idx_eew = mode == MEM_INDEXED ? idx_eew : instr.eew;
      if (mode == MEM_WHOLE) instr.whole_regs = whole_regs;
      else if (mode != MEM_MASK) instr.nf_m1 = nf - 1;
    end
    instr.update();
    return instr;
  endfunction

  function issue_src_t src_shape(src_use_e kind, int base, int count, eew_e eew);
    issue_src_t s;
    s.kind = kind;
    s.base = vreg_t'(base);
    s.count = COUNT_W'(max2(0, count));
    s.eew = eew;
    return s;
  endfunction

  // Dispatch payload for the issue block
  function issue_disp_t issue_shape(avc_instr instr);
    issue_disp_t d = '0;
    src_use_e use_of[3];
    int base_of[3];
    int count_of[3];
    eew_e eew_of[3];
    d.stag = instr.stag;
    d.fu = unit;
    d.evl = VL_W'(instr.evl);
    d.vstart = VSTART_W'(instr.vstart);
    d.eew = step_eew();
    d.nf_m1 = segment() ? FIELD_W'(nf - 1) : '0;
    d.masked = masked;
    foreach (use_of[r]) begin
      use_of[r] = SRC_NONE;
      base_of[r] = 0;
      count_of[r] = 0;
      eew_of[r] = sew;
    end

    // Destination
    d.dst.kind = DST_STEP;
    d.dst.base = vreg_t'(vd);
    d.dst.count = COUNT_W'(max2(0, regs_log2(dst_eew())));
    d.dst.eew = dst_eew();
    if (kind == SYS_VREDSUM) d.dst.kind = DST_END;
    if (kind == SYS_VMSLTU) d.dst.kind = DST_MASK;
    if (kind == SYS_STORE) d.dst.kind = DST_NONE;
    if (d.dst.kind != DST_STEP) d.dst.count = '0;
    if (kind == SYS_STORE) d.dst = '0;

    // Sources by role
    case (kind)
      SYS_VADD, SYS_VMUL, SYS_VMSLTU: begin
        use_of[ROLE_VS1] = SRC_STEP;
        use_of[ROLE_VS2] = SRC_STEP;
      end
      SYS_VXOR, SYS_VAND: use_of[ROLE_VS2] = SRC_STEP;
      SYS_VMACC: begin
        use_of[ROLE_VS1] = SRC_STEP;
        use_of[ROLE_VS2] = SRC_STEP;
        use_of[ROLE_VD] = SRC_STEP;
      end
      SYS_VWADD: begin
        use_of[ROLE_VS1] = SRC_HALF;
        use_of[ROLE_VS2] = SRC_HALF;
      end
      SYS_VNSRL: use_of[ROLE_VS2] = SRC_DOUBLE;
      SYS_VREDSUM: begin
        use_of[ROLE_VS1] = SRC_FIRST;
        use_of[ROLE_VS2] = SRC_STEP;
      end
      SYS_VRGATHER: begin
        use_of[ROLE_VS1] = SRC_STEP;
        use_of[ROLE_VS2] = SRC_WHOLE;
      end
      SYS_VSLIDEUP, SYS_VSLIDEDOWN: use_of[ROLE_VS2] = SRC_WHOLE;
      SYS_VCOMPRESS: begin
        use_of[ROLE_VS1] = SRC_WHOLE;
        use_of[ROLE_VS2] = SRC_WHOLE;
      end
      SYS_LOAD: if (mode == MEM_INDEXED) use_of[ROLE_VS2] = SRC_INDEX;
      SYS_STORE: begin
        use_of[ROLE_VD] = SRC_STEP;
        if (mode == MEM_INDEXED) use_of[ROLE_VS2] = SRC_INDEX;
      end
      default: ;
    endcase
    base_of[ROLE_VS1] = vs1;
    base_of[ROLE_VS2] = vs2;
    base_of[ROLE_VD] = vd;
    eew_of[ROLE_VS2] = vs2_eew();
    count_of[ROLE_VS1] = use_of[ROLE_VS1] inside {SRC_FIRST} || kind == SYS_VCOMPRESS ? 0 : regs_log2(sew);
    count_of[ROLE_VS2] = regs_log2(vs2_eew());
    count_of[ROLE_VD] = regs_log2(sew);
    for (int r = 0; r < 3; r++)
      if (use_of[r] != SRC_NONE) d.src[slot[r]] = src_shape(use_of[r], base_of[r], count_of[r], eew_of[r]);
    return d;
  endfunction

  // Shuffle the source slots
  function void place_slots();
    int free[$] = '{0, 1, 2};
    free.shuffle();
    foreach (slot[r]) slot[r] = -1;
    slot[ROLE_VS1] = free[0];
    slot[ROLE_VS2] = free[1];
    slot[ROLE_VD] = free[2];
  endfunction

  function string mnemonic();
    string m;
    case (kind)
      SYS_VADD: m = "vadd.vv";
      SYS_VXOR: m = "vxor.vx";
      SYS_VAND: m = "vand.vx";
      SYS_VMUL: m = "vmul.vv";
      SYS_VMACC: m = "vmacc.vv";
      SYS_VWADD: m = "vwadd.vv";
      SYS_VNSRL: m = "vnsrl.wx";
      SYS_VREDSUM: m = "vredsum.vs";
      SYS_VRGATHER: m = "vrgather.vv";
      SYS_VSLIDEUP: m = "vslideup.vx";
      SYS_VSLIDEDOWN: m = "vslidedown.vx";
      SYS_VCOMPRESS: m = "vcompress.vm";
      SYS_VMSLTU: m = "vmsltu.vv";
      default: begin
        string mode_name;
        case (mode)
          MEM_STRIDED: mode_name = "s";
          MEM_INDEXED: mode_name = $sformatf("uxei%0d", eew_bits(idx_eew));
          MEM_FOF: mode_name = "ff";
          MEM_WHOLE: mode_name = $sformatf("%0dr", whole_regs);
          MEM_MASK: mode_name = "m";
          default: mode_name = "";
        endcase
        m = $sformatf("v%s%s%s%s", kind == SYS_LOAD ? "l" : "s", segment() ? $sformatf("seg%0d", nf) : "",
                      mode == MEM_MASK ? "" : $sformatf("e%0d", eew_bits(sew)), mode_name);
        if (mode == MEM_FOF) m = $sformatf("vl%se%0dff", segment() ? $sformatf("seg%0d", nf) : "", eew_bits(sew));
      end
    endcase
    return m;
  endfunction

  function string name();
    string regs = $sformatf("v%0d", vd);
    if (vs2 >= 0) regs = {regs, $sformatf(", v%0d", vs2)};
    if (vs1 >= 0) regs = {regs, $sformatf(", v%0d", vs1)};
    if (is_memory()) regs = {regs, $sformatf(", %h", base)};
    if (kind inside {SYS_VXOR, SYS_VAND, SYS_VNSRL, SYS_VSLIDEUP, SYS_VSLIDEDOWN}) regs = {regs, $sformatf(", %0d", imm)};
    if (is_memory() && mode == MEM_STRIDED) regs = {regs, $sformatf(", %0d", $signed(stride))};
    return $sformatf("#%0d %s %s%s e%0d lmul %0d vl %0d vstart %0d", id, mnemonic(), regs, masked ? ", v0.t" : "",
                     eew_bits(sew), lmul, vl, vstart);
  endfunction
endclass

// Program, found from any refetched or resumed copy
class sys_program;
  sys_vinstr op_of[avc_instr];
  sys_vinstr listing[$];

  function avc_instr add(sys_vinstr op);
    avc_instr instr = op.make_instr();
    op_of[instr] = op;
    listing.push_back(op);
    return instr;
  endfunction

  function sys_vinstr find(avc_instr instr);
    avc_instr at = instr;
    while (at != null) begin
      if (op_of.exists(at)) begin
        if (at != instr) op_of[instr] = op_of[at];
        return op_of[at];
      end
      at = at.refetched_from;
    end
    return null;
  endfunction
endclass
