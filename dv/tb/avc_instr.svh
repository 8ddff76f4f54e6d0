// Vector instruction as the scalar core sends it

class avc_instr;
  // Dispatch fields
  scalar_tag_t stag;
  op_class_e op_class = FU_ALU;
  mem_mode_e mem_mode = MEM_UNIT;
  int nf_m1;
  eew_e eew = EEW_32;
  eew_e src_eew = EEW_32;
  eew_e idx_eew = EEW_32;
  int vl;
  int evl;
  int vstart;
  group_mode_e group_mode = GRP_RANGE;
  bit no_stop;
  bit flag_fp;
  bit flag_sat;
  bit chain_valid;
  vcu_tag_t chain_tag;

  // Construction controls
  bit stag_fixed;
  bit evl_fixed;
  int whole_regs;

  // Directives for the models
  avc_xlate_step xlate_steps[$];
  int req_order[$];
  int cpl_order[$];
  logic [5:0] cpl_flags[$];
  bit hold_requests;
  int hold_from = NEVER;

  // Fault plan for the load-store unit model
  int fault_elem = -1;
  int fault_higher = -1;
  int fault_above = -1;
  logic [CAUSE_W-1:0] fault_cause = '0;
  logic [TVAL_W-1:0] fault_tval = '0;
  bit xlate_hold;
  bit xlate_manual;
  int cpl_wait;

  // Scalar core bookkeeping
  bit generated;
  int stag_gap = 1;
  bit query_after;
  int resolve_time;

  // Derived
  logic [MAX_GROUPS-1:0] group_mask;
  int nf = 1;

  // Results
  int seq = -1;
  vcu_tag_t tag;
  int disp_cycle = -1;
  int ans_cycle = -1;
  int ret_cycle = -1;
  retire_t ret;
  bit dispatched;
  bit retired;
  bit discarded;

  // Trap, trim and kill outcome
  int event_cycle = -1;
  answer_t answer;
  bit squashed;
  int kill_cycle = -1;
  avc_instr refetch;
  avc_instr refetched_from;
  avc_instr resume_after;

  // Interrupt accept that named this instruction as its point
  int irq_cycle = -1;
  irq_accept_t irq_accept;

  function bit is_memory();
    return is_memory_class(op_class);
  endfunction

  // Recompute evl and the tracked groups
  function void update();
    nf = is_memory() ? nf_m1 + 1 : 1;
    if (!evl_fixed) begin
      if (is_memory() && mem_mode == MEM_MASK) evl = (vl + 7) / 8;
      else if (whole_regs > 0) evl = whole_regs * elems_per_group(eew);
      else evl = vl;
    end
    group_mask = dispatch_groups(payload());
  endfunction

  function dispatch_t payload();
    dispatch_t d;
    d.stag = stag;
    d.op_class = op_class;
    d.mem_mode = mem_mode;
    d.nf_m1 = nf_m1[FIELD_W-1:0];
    d.eew = eew;
    d.src_eew = src_eew;
    d.idx_eew = idx_eew;
    d.vl = vl[VL_W-1:0];
    d.evl = evl[VL_W-1:0];
    d.vstart = vstart[VSTART_W-1:0];
    d.group_mode = group_mode;
    d.no_stop = no_stop;
    d.flag_fp = flag_fp;
    d.flag_sat = flag_sat;
    d.chain_valid = chain_valid;
    d.chain_tag = chain_tag;
    return d;
  endfunction

  function void chain_to(avc_instr producer);
    chain_valid = 1'b1;
    chain_tag = producer.tag;
  endfunction

  function string describe();
    return $sformatf("stag %0d %s %s eew %0d nf %0d vl %0d evl %0d vstart %0d %s groups %b%s",
                     stag, op_class.name(), is_memory() ? mem_mode.name() : "",
                     8 << int'(eew), nf, vl, evl, vstart, group_mode.name(), group_mask,
                     chain_valid ? $sformatf(" chain %0d", chain_tag) : "");
  endfunction

  // Arithmetic instruction with evl = vl
  static function avc_instr arith(op_class_e cls, eew_e eew, int vl, int vstart = 0,
                                  group_mode_e mode = GRP_RANGE);
    avc_instr instr = new();
    instr.op_class = cls;
    instr.eew = eew;
    instr.src_eew = eew;
    instr.idx_eew = eew;
    instr.vl = vl;
    instr.vstart = vstart;
    instr.group_mode = mode;
    instr.update();
    return instr;
  endfunction

  // Load or store; nf counts registers for whole-register accesses
  static function avc_instr mem(op_class_e cls, mem_mode_e mode, eew_e eew, int vl,
                                int vstart = 0, int nf = 1);
    avc_instr instr = new();
    instr.op_class = cls;
    instr.mem_mode = mode;
    instr.eew = mode == MEM_MASK ? EEW_8 : eew;
    instr.src_eew = instr.eew;
    instr.idx_eew = instr.eew;
    instr.vl = vl;
    instr.vstart = vstart;
    instr.group_mode = GRP_RANGE;
    if (mode == MEM_WHOLE) instr.whole_regs = nf;
    else if (mode != MEM_MASK) instr.nf_m1 = nf - 1;
    instr.update();
    return instr;
  endfunction

  // Copy for a dispatch after a kill; results and directives start afresh
  function avc_instr clone();
    avc_instr copy = new();
    copy.op_class = op_class;
    copy.mem_mode = mem_mode;
    copy.nf_m1 = nf_m1;
    copy.eew = eew;
    copy.src_eew = src_eew;
    copy.idx_eew = idx_eew;
    copy.vl = vl;
    copy.evl = evl;
    copy.vstart = vstart;
    copy.group_mode = group_mode;
    copy.no_stop = no_stop;
    copy.flag_fp = flag_fp;
    copy.flag_sat = flag_sat;
    copy.evl_fixed = evl_fixed;
    copy.whole_regs = whole_regs;
    copy.generated = generated;
    copy.query_after = query_after;
    copy.refetched_from = this;
    copy.update();
    return copy;
  endfunction

  static function avc_xlate_step xlate_fault(int elem, logic [CAUSE_W-1:0] cause,
                                             logic [TVAL_W-1:0] tval, int gap = 0);
    avc_xlate_step step;
    step.lo = elem;
    step.hi = elem;
    step.fault = 1'b1;
    step.cause = cause;
    step.tval = tval;
    step.gap = gap;
    step.same_cycle = 1'b0;
    return step;
  endfunction

  static function avc_xlate_step xlate_range(int lo, int hi, int gap = 0);
    avc_xlate_step step;
    step.lo = lo;
    step.hi = hi;
    step.fault = 1'b0;
    step.cause = '0;
    step.tval = '0;
    step.gap = gap;
    step.same_cycle = 1'b0;
    return step;
  endfunction
endclass
