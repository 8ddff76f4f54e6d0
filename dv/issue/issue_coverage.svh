// Lane issue cover points

class issue_coverage;
  typedef enum int {
    NOTICE_KILL,
    NOTICE_KILL_STAGED,
    NOTICE_TRAP,
    NOTICE_TRIM,
    NOTICE_IRQ_STOP,
    NOTICE_IRQ_AFTER,
    NOTICE_IRQ_HEAD,
    NOTICE_IRQ_IDLE,
    NOTICE_RETIRE,
    NOTICE_REDISPATCH
  } notice_e;

  typedef enum int {
    HOLD_RAW,
    HOLD_WAW,
    HOLD_WAR
  } hold_e;

  typedef enum int {
    USE_SRC_STEP,
    USE_SRC_HALF,
    USE_SRC_DOUBLE,
    USE_SRC_WHOLE,
    USE_SRC_FIRST,
    USE_SRC_INDEX,
    USE_MASKED,
    USE_DST_STEP,
    USE_DST_END,
    USE_DST_MASK,
    USE_SEGMENT
  } use_e;

  typedef enum int {
    EFFECT_DROPS_ALL,
    EFFECT_KEEPS,
    EFFECT_KEEPS_EMPTY
  } effect_e;

  typedef enum int {
    EVENT_REPLACE,
    EVENT_REPLACE_UNRETIRED,
    EVENT_ALL_FIVE,
    EVENT_READ_HELD,
    EVENT_KILL_WAITING,
    EVENT_STRAY_NOTICE,
    EVENT_STOP_STAGED,
    EVENT_MALFORMED
  } event_e;

  // Widening and narrowing kinds are crossed with their narrow EEW, which is never e64
  covergroup shape_cg with function sample (issue_kind_e kind, eew_e eew, eew_e narrow, int count, bit masked,
                                            bit vstart, bit empty);
    kind_cp: coverpoint kind {
      bins arith = {KIND_ARITH};
      bins muladd = {KIND_MULADD};
      bins widen = {KIND_WIDEN};
      bins widen_wide = {KIND_WIDEN_WIDE};
      bins narrow = {KIND_NARROW};
      bins gather = {KIND_GATHER};
      bins slide = {KIND_SLIDE};
      bins compress = {KIND_COMPRESS};
      bins reduce = {KIND_REDUCE};
      bins compare = {KIND_COMPARE};
      bins splat = {KIND_SPLAT};
      bins scalar = {KIND_SCALAR};
      bins move_whole = {KIND_MOVE_WHOLE};
      bins load = {KIND_LOAD};
      bins load_index = {KIND_LOAD_INDEX};
      bins store = {KIND_STORE};
      bins store_index = {KIND_STORE_INDEX};
    }
    eew_cp: coverpoint eew {
      bins e8 = {EEW_8};
      bins e16 = {EEW_16};
      bins e32 = {EEW_32};
      bins e64 = {EEW_64};
    }
    count_cp: coverpoint count {
      bins one = {0};
      bins two = {1};
      bins four = {2};
      bins eight = {3};
    }
    masked_cp: coverpoint masked {
      bins unmasked = {1'b0};
      bins masked = {1'b1};
    }
    vstart_cp: coverpoint vstart {
      bins zero = {1'b0};
      bins above_zero = {1'b1};
    }
    empty_cp: coverpoint empty {
      bins steps = {1'b0};
      bins empty = {1'b1};
    }
    plain_kind_cp: coverpoint kind {
      bins arith = {KIND_ARITH};
      bins muladd = {KIND_MULADD};
      bins gather = {KIND_GATHER};
      bins slide = {KIND_SLIDE};
      bins compress = {KIND_COMPRESS};
      bins reduce = {KIND_REDUCE};
      bins compare = {KIND_COMPARE};
      bins splat = {KIND_SPLAT};
      bins scalar = {KIND_SCALAR};
      bins move_whole = {KIND_MOVE_WHOLE};
      bins load = {KIND_LOAD};
      bins load_index = {KIND_LOAD_INDEX};
      bins store = {KIND_STORE};
      bins store_index = {KIND_STORE_INDEX};
    }
    width_kind_cp: coverpoint kind {
      bins widen = {KIND_WIDEN};
      bins widen_wide = {KIND_WIDEN_WIDE};
      bins narrow = {KIND_NARROW};
    }
    narrow_cp: coverpoint narrow {
      bins e8 = {EEW_8};
      bins e16 = {EEW_16};
      bins e32 = {EEW_32};
    }
    kind_by_eew: cross plain_kind_cp, eew_cp;
    width_by_eew: cross width_kind_cp, narrow_cp;
  endgroup

  covergroup segment_cg with function sample (op_class_e fu, int nf, int field_regs);
    fu_cp: coverpoint fu {
      bins load = {FU_LOAD};
      bins store = {FU_STORE};
    }
    nf_cp: coverpoint nf {
      bins nf[] = {[2 : 8]};
    }
    field_cp: coverpoint field_regs {
      bins one = {1};
      bins two = {2};
      bins four = {4};
    }
    fu_by_nf: cross fu_cp, nf_cp;
  endgroup

  covergroup notice_cg with function sample (notice_e notice);
    notice_cp: coverpoint notice {
      bins kill = {NOTICE_KILL};
      bins kill_staged = {NOTICE_KILL_STAGED};
      bins trap = {NOTICE_TRAP};
      bins trim = {NOTICE_TRIM};
      bins irq_stop = {NOTICE_IRQ_STOP};
      bins irq_after = {NOTICE_IRQ_AFTER};
      bins irq_head = {NOTICE_IRQ_HEAD};
      bins irq_idle = {NOTICE_IRQ_IDLE};
      bins retire = {NOTICE_RETIRE};
      bins redispatch = {NOTICE_REDISPATCH};
    }
  endgroup

  // Holds of each FU's next step by kind; a store writes no register, so it is held only by a
  // read after write
  covergroup hold_cg with function sample (hold_e hold, op_class_e fu, int pair);
    hold_cp: coverpoint hold {
      bins raw = {HOLD_RAW};
      bins waw = {HOLD_WAW};
      bins war = {HOLD_WAR};
    }
    fu_cp: coverpoint fu {
      bins load = {FU_LOAD};
      bins store = {FU_STORE};
      bins mac = {FU_MAC};
      bins alu = {FU_ALU};
      bins perm = {FU_PERM};
    }
    hold_by_fu: coverpoint pair {
      bins raw_load = {HOLD_RAW * 8 + FU_LOAD};
      bins raw_store = {HOLD_RAW * 8 + FU_STORE};
      bins raw_mac = {HOLD_RAW * 8 + FU_MAC};
      bins raw_alu = {HOLD_RAW * 8 + FU_ALU};
      bins raw_perm = {HOLD_RAW * 8 + FU_PERM};
      bins waw_load = {HOLD_WAW * 8 + FU_LOAD};
      bins waw_mac = {HOLD_WAW * 8 + FU_MAC};
      bins waw_alu = {HOLD_WAW * 8 + FU_ALU};
      bins waw_perm = {HOLD_WAW * 8 + FU_PERM};
      bins war_load = {HOLD_WAR * 8 + FU_LOAD};
      bins war_mac = {HOLD_WAR * 8 + FU_MAC};
      bins war_alu = {HOLD_WAR * 8 + FU_ALU};
      bins war_perm = {HOLD_WAR * 8 + FU_PERM};
    }
  endgroup

  // Operand uses of every step taken
  covergroup use_cg with function sample (use_e operand_use);
    use_cp: coverpoint operand_use {
      bins src_step = {USE_SRC_STEP};
      bins src_half = {USE_SRC_HALF};
      bins src_double = {USE_SRC_DOUBLE};
      bins src_whole = {USE_SRC_WHOLE};
      bins src_first = {USE_SRC_FIRST};
      bins src_index = {USE_SRC_INDEX};
      bins masked = {USE_MASKED};
      bins dst_step = {USE_DST_STEP};
      bins dst_end = {USE_DST_END};
      bins dst_mask = {USE_DST_MASK};
      bins segment = {USE_SEGMENT};
    }
  endgroup

  // Stops that reach an instruction in the block, by what they leave of it
  covergroup stop_cg with function sample (issue_stop_e kind, effect_e effect);
    kind_cp: coverpoint kind {
      bins trap = {STOP_TRAP};
      bins trim = {STOP_TRIM};
      bins irq = {STOP_IRQ};
    }
    effect_cp: coverpoint effect {
      bins drops_all = {EFFECT_DROPS_ALL};
      bins keeps = {EFFECT_KEEPS};
      bins keeps_empty = {EFFECT_KEEPS_EMPTY};
    }
    kind_by_effect: cross kind_cp, effect_cp;
  endgroup

  covergroup event_cg with function sample (event_e event_kind);
    event_cp: coverpoint event_kind {
      bins replace = {EVENT_REPLACE};
      bins replace_unretired = {EVENT_REPLACE_UNRETIRED};
      bins all_five = {EVENT_ALL_FIVE};
      bins read_held = {EVENT_READ_HELD};
      bins kill_waiting = {EVENT_KILL_WAITING};
      bins stray_notice = {EVENT_STRAY_NOTICE};
      bins stop_staged = {EVENT_STOP_STAGED};
      bins malformed = {EVENT_MALFORMED};
    }
  endgroup

  covergroup error_cg with function sample (issue_err_bit_e error);
    error_cp: coverpoint error {
      bins cpl_free = {IERR_CPL_FREE};
      bins cpl_reg = {IERR_CPL_REG};
      bins shape = {IERR_SHAPE};
      bins replace = {IERR_REPLACE};
      bins job_overflow = {IERR_JOB_OVERFLOW};
    }
  endgroup

  function new();
    shape_cg = new();
    segment_cg = new();
    notice_cg = new();
    hold_cg = new();
    use_cg = new();
    stop_cg = new();
    event_cg = new();
    error_cg = new();
  endfunction

  function void dispatched(issue_instr instr);
    int count = instr.shape_count();
    eew_e narrow = instr.kind inside {KIND_WIDEN, KIND_WIDEN_WIDE} ? eew_e'(int'(instr.eew) - 1) : instr.eew;
    if (instr.kind == KIND_DIRECTED) return;
    shape_cg.sample(instr.kind, instr.eew, narrow, count, instr.masked, instr.vstart > 0, instr.vstart >= instr.evl);
    if (instr.nf > 1) segment_cg.sample(instr.fu, instr.nf, 1 << count);
  endfunction

  function void held(hold_e hold, int fu);
    hold_cg.sample(hold, op_class_e'(fu), int'(hold) * 8 + fu);
  endfunction

  function void step_taken(issue_instr instr);
    for (int s = 0; s < NUM_SRCS; s++)
      case (instr.src[s].kind)
        SRC_STEP: use_cg.sample(USE_SRC_STEP);
        SRC_HALF: use_cg.sample(USE_SRC_HALF);
        SRC_DOUBLE: use_cg.sample(USE_SRC_DOUBLE);
        SRC_WHOLE: use_cg.sample(USE_SRC_WHOLE);
        SRC_FIRST: use_cg.sample(USE_SRC_FIRST);
        SRC_INDEX: use_cg.sample(USE_SRC_INDEX);
        default: ;
      endcase
    case (instr.dst.kind)
      DST_STEP: use_cg.sample(USE_DST_STEP);
      DST_END: use_cg.sample(USE_DST_END);
      DST_MASK: use_cg.sample(USE_DST_MASK);
      default: ;
    endcase
    if (instr.masked) use_cg.sample(USE_MASKED);
    if (instr.nf > 1) use_cg.sample(USE_SEGMENT);
  endfunction

  // A kept step whose elements all lie at or above the stop still issues and writes nothing
  function void sample_stop(issue_instr instr, int elem, int last, issue_stop_e kind);
    effect_e effect = last == 0 ? EFFECT_DROPS_ALL : EFFECT_KEEPS;
    if (last > 0 && instr.steps[last - 1].elem_lo >= elem) effect = EFFECT_KEEPS_EMPTY;
    stop_cg.sample(kind, effect);
  endfunction
endclass
