// Memory address unit cover points

class mau_coverage;
  typedef enum int {
    PIECE_CONTIGUOUS,
    PIECE_ELEMENT,
    PIECE_SEGMENT
  } piece_kind_e;

  typedef enum int {
    FAULT_PAGE,
    FAULT_ACCESS,
    FAULT_MISALIGNED
  } fault_kind_e;

  typedef enum int {
    CUT_TRAP,
    CUT_TRIM,
    CUT_INTERRUPT,
    CUT_KILL
  } cutoff_e;

  typedef enum int {
    FULL_RECORDS,
    FULL_SLOTS,
    FULL_QUEUE
  } full_e;

  logic [MAU_ERR_W-1:0] last_errors;

  covergroup shape_cg with function sample (mem_mode_e mode, eew_e eew, bit segment);
    mode_cp: coverpoint mode {
      bins unit = {MEM_UNIT};
      bins strided = {MEM_STRIDED};
      bins indexed = {MEM_INDEXED};
      bins fof = {MEM_FOF};
    }
    eew_cp: coverpoint eew {
      bins e8 = {EEW_8};
      bins e16 = {EEW_16};
      bins e32 = {EEW_32};
      bins e64 = {EEW_64};
    }
    segment_cp: coverpoint segment {
      bins single = {1'b0};
      bins segment = {1'b1};
    }
    mode_by_eew_by_segment: cross mode_cp, eew_cp, segment_cp;
  endgroup

  // Whole-register and mask accesses take no segment count and no mask
  covergroup whole_mask_cg with function sample (mem_mode_e mode, eew_e eew, bit store);
    whole_eew_cp: coverpoint eew iff (mode == MEM_WHOLE) {
      bins e8 = {EEW_8};
      bins e16 = {EEW_16};
      bins e32 = {EEW_32};
      bins e64 = {EEW_64};
    }
    mask_cp: coverpoint store iff (mode == MEM_MASK) {
      bins load = {1'b0};
      bins store = {1'b1};
    }
  endgroup

  covergroup masked_cg with function sample (mem_mode_e mode, bit masked, eew_e index_eew);
    mode_cp: coverpoint mode {
      bins unit = {MEM_UNIT};
      bins strided = {MEM_STRIDED};
      bins indexed = {MEM_INDEXED};
      bins fof = {MEM_FOF};
    }
    masked_cp: coverpoint masked {
      bins unmasked = {1'b0};
      bins masked = {1'b1};
    }
    mode_by_mask: cross mode_cp, masked_cp;
    index_eew_cp: coverpoint index_eew iff (mode == MEM_INDEXED) {
      bins e8 = {EEW_8};
      bins e16 = {EEW_16};
      bins e32 = {EEW_32};
      bins e64 = {EEW_64};
    }
  endgroup

  covergroup fault_cg with function sample (piece_kind_e kind, fault_kind_e fault);
    kind_cp: coverpoint kind {
      bins contiguous = {PIECE_CONTIGUOUS};
      bins element = {PIECE_ELEMENT};
      bins segment = {PIECE_SEGMENT};
    }
    fault_cp: coverpoint fault {
      bins page = {FAULT_PAGE};
      bins access = {FAULT_ACCESS};
      bins misaligned = {FAULT_MISALIGNED};
    }
    kind_by_fault: cross kind_cp, fault_cp;
  endgroup

  // A segment across two pages, faulting on its first page or only on its second
  covergroup straddle_cg with function sample (bit second_page);
    page_cp: coverpoint second_page {
      bins first_page = {1'b0};
      bins second_page = {1'b1};
    }
  endgroup

  covergroup lookup_cg with function sample (bit done, bit out_of_order, bit response);
    reuse_cp: coverpoint done iff (!response) {
      bins pending = {1'b0};
      bins done = {1'b1};
    }
    response_cp: coverpoint out_of_order iff (response) {
      bins in_order = {1'b0};
      bins out_of_order = {1'b1};
    }
  endgroup

  covergroup cutoff_cg with function sample (cutoff_e cutoff, bit queued);
    cutoff_cp: coverpoint cutoff {
      bins trap = {CUT_TRAP};
      bins trim = {CUT_TRIM};
      bins interrupt = {CUT_INTERRUPT};
      bins kill = {CUT_KILL};
    }
    queued_cp: coverpoint queued {bins queued = {1'b1};}
    cutoff_with_pieces: cross cutoff_cp, queued_cp;
  endgroup

  covergroup release_cg with function sample (bit load_behind);
    waiting_cp: coverpoint load_behind {
      bins alone = {1'b0};
      bins load_behind = {1'b1};
    }
  endgroup

  covergroup full_cg with function sample (full_e what);
    full_cp: coverpoint what {
      bins records = {FULL_RECORDS};
      bins slots = {FULL_SLOTS};
      bins queue = {FULL_QUEUE};
    }
  endgroup

  covergroup error_cg with function sample (mau_err_bit_e error);
    error_cp: coverpoint error {
      bins tlb_id = {MERR_TLB_ID};
      bins operand = {MERR_OPERAND};
      bins instr_fields = {MERR_INSTR_FIELDS};
      bins mem_handshake = {MERR_MEM_HANDSHAKE};
    }
  endgroup

  function new();
    shape_cg = new();
    whole_mask_cg = new();
    masked_cg = new();
    fault_cg = new();
    straddle_cg = new();
    lookup_cg = new();
    cutoff_cg = new();
    release_cg = new();
    full_cg = new();
    error_cg = new();
  endfunction

  function piece_kind_e kind_of(mau_op op);
    if (op.contiguous()) return PIECE_CONTIGUOUS;
    return op.nf > 1 ? PIECE_SEGMENT : PIECE_ELEMENT;
  endfunction

  // Sample a cycle before the models update from it
  function void sample(mau_env env, mau_in_t in, mau_out_t out, mau_probe_t probe);
    if (in.rst_n !== 1'b1) begin
      last_errors = '0;
      return;
    end

    // Instruction shapes at the intake
    if (in.instr_valid && out.instr_ready === 1'b1) begin
      mau_instr_t instr = in.instr;
      if (instr.mem_mode inside {MEM_WHOLE, MEM_MASK}) whole_mask_cg.sample(instr.mem_mode, instr.eew, instr.store);
      else begin
        shape_cg.sample(instr.mem_mode, instr.eew, instr.nf_m1 != '0);
        masked_cg.sample(instr.mem_mode, instr.masked, instr.idx_eew);
      end
    end

    // Lowest faults by piece kind and cause
    for (int p = 0; p < XLATE_PORTS; p++)
      if (out.xlate_valid[p] === 1'b1 && out.xlate[p].fault === 1'b1) sample_fault(env, out.xlate[p]);

    // Lookup reuse and answer order
    if (probe.slot_reuse) lookup_cg.sample(probe.slot_reuse_done, 1'b0, 1'b0);
    if (in.tlb_rsp_valid && env.tlb.owed.size() > 0)
      lookup_cg.sample(1'b0, env.tlb.owed[0].id != in.tlb_rsp.id, 1'b1);

    // Cutoffs while pieces sit in the queue
    if (in.ans_event_valid && in.ans_event.kind == ANS_TRAP) cutoff_cg.sample(CUT_TRAP, probe.queue_busy);
    if (in.ans_event_valid && in.ans_event.kind == ANS_TRIM) cutoff_cg.sample(CUT_TRIM, probe.queue_busy);
    if (in.irq_accept_valid) cutoff_cg.sample(CUT_INTERRUPT, probe.queue_busy);
    if (in.kill_valid) cutoff_cg.sample(CUT_KILL, probe.queue_busy);

    sample_release(env);

    if (probe.records_full) full_cg.sample(FULL_RECORDS);
    if (probe.slots_full) full_cg.sample(FULL_SLOTS);
    if (probe.queue_full) full_cg.sample(FULL_QUEUE);

    // Error bits as they rise
    for (int b = 0; b < MAU_ERR_W; b++)
      if (out.err_status[b] === 1'b1 && !last_errors[b]) error_cg.sample(mau_err_bit_e'(b));
    last_errors = out.err_status;
  endfunction

  function void sample_fault(mau_env env, xlate_t x);
    bit window;
    mau_op op = env.vcu.owner(x.tag, env.cycle, window);
    fault_kind_e fault;
    int first = -1;
    int last = -1;
    if (op == null || window || int'(x.lo) != op.fault_elem) return;
    if (x.cause inside {CAUSE_LOAD_MISALIGNED, CAUSE_STORE_MISALIGNED}) fault = FAULT_MISALIGNED;
    else if (x.cause inside {CAUSE_LOAD_ACCESS, CAUSE_STORE_ACCESS}) fault = FAULT_ACCESS;
    else fault = FAULT_PAGE;
    fault_cg.sample(kind_of(op), fault);
    if (op.nf == 1 || fault == FAULT_MISALIGNED) return;

    // Find the pieces of the faulting segment
    foreach (op.pieces[k])
      for (int b = 0; b < BLOCK_BYTES; b++)
        if (op.pieces[k].bytes[b] && op.pieces[k].elem_of[b] == op.fault_elem) begin
          if (first < 0) first = k;
          last = k;
        end
    if (first < 0 || op.pieces[first].vblock >> (PAGE_W - BLOCK_W) == op.pieces[last].vblock >> (PAGE_W - BLOCK_W)) return;
    straddle_cg.sample(!op.pieces[first].fault);
  endfunction

  // A store held below its release limit, with or without a younger load that owes an access
  function void sample_release(mau_env env);
    bit waiting = 1'b0;
    bit load_behind = 1'b0;
    foreach (env.vcu.intake_order[i]) begin
      mau_op op = env.vcu.intake_order[i];
      int k = op.next_piece;
      if (op.phantom || op.accesses_left(env.cycle) == 0) continue;
      if (waiting && !op.store) load_behind = 1'b1;
      if (!waiting && op.store && k < op.first_fault_piece
          && op.highest_elem(op.pieces[k], op.issue_bytes(k, env.cycle)) >= op.release_at(env.cycle))
        waiting = 1'b1;
    end
    if (waiting) release_cg.sample(load_behind);
  endfunction
endclass
