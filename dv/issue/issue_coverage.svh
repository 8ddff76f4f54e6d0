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

  covergroup shape_cg with function sample (issue_kind_e kind, eew_e eew, int count, bit masked, bit vstart, bit empty);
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
    kind_by_eew: cross kind_cp, eew_cp;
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

  covergroup hold_cg with function sample (hold_e hold, op_class_e fu);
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
    hold_by_fu: cross hold_cp, fu_cp;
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
    error_cg = new();
  endfunction

  function void dispatched(issue_instr instr);
    int count = instr.shape_count();
    if (instr.kind == KIND_DIRECTED) return;
    shape_cg.sample(instr.kind, instr.eew, count, instr.masked, instr.vstart > 0, instr.vstart >= instr.evl);
    if (instr.nf > 1) segment_cg.sample(instr.fu, instr.nf, 1 << count);
  endfunction
endclass
