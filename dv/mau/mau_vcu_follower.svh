// VCU side taken from a real VCU

class mau_vcu_follower extends mau_vcu_model;
  function new(mau_knobs knobs, mau_scoreboard sb, mau_ref_model model, mau_tlb_model tlb);
    super.new(knobs, sb, model, tlb);
  endfunction

  virtual function void plan();
  endfunction

  // Live memory instruction of a tag, and of a scalar tag where the notice carries one, because
  // the tag can belong to an arithmetic entry that the VCU retires in a notice's cycle
  function mau_op live_op(vcu_tag_t tag, int stag = -1);
    foreach (live[i])
      if (live[i].tag == tag && !live[i].killed && !live[i].retired && !live[i].abandoned
          && (stag < 0 || live[i].stag == stag))
        return live[i];
    return null;
  endfunction

  // A memory instruction the VCU took in this cycle
  function void dispatched_now(mau_op op, vcu_tag_t tag, scalar_tag_t stag);
    op.tag = tag;
    op.stag = int'(stag);
    op.dispatched = 1'b1;
    op.disp_cycle = cycle;
    op.seed = $urandom();
    op.present_cycle = cycle + 1;
    op.early_beats = knobs.early_beat_pct > 0 && chance(knobs.early_beat_pct);
    op.release_limit = op.vstart;
    op.release_before = op.vstart;
    op.frontier = op.vstart;
    model.build(op);
    foreach (op.pages[vpn]) tlb.known_pages[vpn] = 1'b1;
    live.push_back(op);
    all_ops.push_back(op);
    instr_q.push_back(op);
    dispatched++;
    op.beats_left = 0;
    if (op.has_elements()) begin
      if (op.masked) begin
        beat_op.push_back(op);
        beat_data.push_back(op.mask);
        op.beats_left++;
      end
      if (op.mode == MEM_INDEXED)
        for (int g = op.first_index_beat(); g <= op.last_index_beat(); g++) begin
          beat_op.push_back(op);
          beat_data.push_back(op.index_beat(g));
          op.beats_left++;
        end
    end
  endfunction

  // The VCU's notices of this cycle, the retire record ahead of the kill
  function void follow(logic ret_valid, retire_t ret, logic kill_valid, logic [NUM_ENTRIES-1:0] kill_mask,
                       logic event_valid, answer_t answer, logic irq_valid, irq_accept_t irq, logic rel_valid,
                       release_t rel);
    mau_op op;
    if (ret_valid === 1'b1) begin
      op = live_op(ret.tag, int'(ret.stag));
      if (op != null) begin
        op.retired = 1'b1;
        op.retire_cycle = cycle;
        retirements++;
      end
    end
    if (kill_valid === 1'b1) begin
      kills++;
      for (int t = 0; t < NUM_ENTRIES; t++)
        if (kill_mask[t]) begin
          op = live_op(vcu_tag_t'(t));
          if (op == null) continue;
          op.killed = 1'b1;
          op.kill_cycle = cycle;
          killed_ops++;
        end
    end
    if (event_valid === 1'b1 && answer.kind inside {ANS_TRAP, ANS_TRIM}) begin
      op = live_op(answer.tag, int'(answer.stag));
      if (op != null && !op.stopped) begin
        op.stopped = 1'b1;
        op.stop_kind = answer.kind;
        op.stop = answer.kind == ANS_TRIM ? int'(answer.vl) : int'(answer.vstart);
        op.stop_cycle = cycle;
        events++;
        if (answer.kind == ANS_TRIM) trims++;
        else traps++;
      end
    end
    if (irq_valid === 1'b1 && !irq.after && !irq.idle) begin
      op = live_op(irq.tag, int'(irq.stag));
      if (op != null && !op.stopped) begin
        op.stopped = 1'b1;
        op.stop_kind = ANS_INTR;
        op.stop = int'(irq.vstart);
        op.stop_cycle = cycle;
        interrupts++;
      end
    end
    if (rel_valid === 1'b1) begin
      op = live_op(rel.tag);
      if (op != null) begin
        op.release_before = op.release_limit;
        op.release_limit = int'(rel.limit);
        op.release_cycle = cycle;
        releases++;
      end
    end
  endfunction

  virtual function void reset();
    super.reset();
  endfunction
endclass
