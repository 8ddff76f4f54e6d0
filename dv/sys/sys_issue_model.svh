// In-order stand-in for the issue block, which checks the bench itself

// Outputs of avc_issue
typedef struct packed {
  logic [NUM_FUS-1:0] step_valid;
  issue_step_t [NUM_FUS-1:0] step;
  logic rf_read_valid;
  vreg_t rf_read_reg;
  logic opnd_valid;
  mau_operand_t opnd;
  logic [ISSUE_ERR_W-1:0] err_status;
} issue_out_t;

class sys_issue_slot;
  issue_disp_t disp;
  int first_group;
  int end_group;
  int next_group;
  int next_field;
  int reports_owed;
  bit freed;
  int order;
endclass

class sys_read_job;
  sys_issue_slot slot;
  int tag;
  int regs[$];
  bit dead;
endclass

// A step leaves only when every older instruction has taken all its steps, has had every write
// reported and has made its operand reads, so the model never needs a register scoreboard
class sys_issue_model;
  sys_issue_slot slots[$];
  sys_read_job reads[$];
  logic [VLEN-1:0] beats[$];
  int beat_tags[$];
  bit read_inflight;
  int read_tag;
  bit read_dead;
  int orders;

  function int group_elems(sys_issue_slot s);
    return elems_per_group(s.disp.eew);
  endfunction

  function int elem_lo(sys_issue_slot s, int g);
    return max2(int'(s.disp.vstart), g * group_elems(s));
  endfunction

  function int elem_hi(sys_issue_slot s, int g);
    return min2(int'(s.disp.evl), (g + 1) * group_elems(s)) - 1;
  endfunction

  function void reset();
    slots.delete();
    reads.delete();
    beats.delete();
    beat_tags.delete();
    read_inflight = 1'b0;
  endfunction

  function bit quiet(sys_issue_slot s);
    return s.next_group >= s.end_group && s.reports_owed == 0;
  endfunction

  function bit older_quiet(int upto);
    for (int i = 0; i < upto; i++) if (!quiet(slots[i])) return 1'b0;
    foreach (reads[i]) if (!reads[i].dead && reads[i].slot != null && reads[i].slot.order < slots[upto].order) return 1'b0;
    return 1'b1;
  endfunction

  function issue_step_t make_step(sys_issue_slot s);
    issue_step_t st = '0;
    int g = s.next_group;
    int f = s.next_field;
    st.tag = s.disp.tag;
    st.group = GROUP_W'(g);
    st.field = FIELD_W'(f);
    st.elem_lo = ELEM_W'(elem_lo(s, g));
    st.elem_hi = ELEM_W'(elem_hi(s, g));
    st.lanes = '1;
    st.first = g == s.first_group && f == 0;
    st.last = g == s.end_group - 1 && f == int'(s.disp.nf_m1);
    st.dst_reg = s.disp.dst.base;
    if (s.disp.dst.kind == DST_STEP)
      st.dst_reg = vreg_t'(int'(s.disp.dst.base) + ((f << int'(s.disp.dst.count)) + g) % 8);
    for (int k = 0; k < NUM_SRCS; k++) begin
      issue_src_t src = s.disp.src[k];
      int offset = 0;
      case (src.kind)
        SRC_STEP: offset = ((f << int'(src.count)) + g) % 8;
        SRC_HALF: offset = g >> 1;
        SRC_DOUBLE: offset = (2 * g) % 8;
        default: offset = 0;
      endcase
      st.src_reg[k] = vreg_t'(int'(src.base) + offset);
    end
    return st;
  endfunction

  function void drive(ref issue_out_t out);
    out = '0;
    for (int fu = 0; fu < NUM_FUS; fu++)
      foreach (slots[i]) begin
        sys_issue_slot s = slots[i];
        if (int'(s.disp.fu) != fu || s.next_group >= s.end_group) continue;
        if (older_quiet(i)) begin
          out.step_valid[fu] = 1'b1;
          out.step[fu] = make_step(s);
        end
        break;
      end

    // Read one operand
    if (reads.size() > 0 && beats.size() + read_inflight < BEAT_DEPTH && reads[0].regs.size() > 0) begin
      sys_read_job job = reads[0];
      bit go = job.slot == null || job.slot.freed;
      foreach (slots[i]) if (slots[i] == job.slot) go = older_quiet(i);
      if (go) begin
        out.rf_read_valid = 1'b1;
        out.rf_read_reg = vreg_t'(job.regs[0]);
      end
    end
    if (beats.size() > 0) begin
      out.opnd_valid = 1'b1;
      out.opnd.tag = vcu_tag_t'(beat_tags[0]);
      out.opnd.data = beats[0];
    end
  endfunction

  // Apply the cycle's transfers and notices
  function void observe(issue_out_t out, logic [NUM_FUS-1:0] step_ready, logic [VLEN-1:0] read_data,
                        logic opnd_ready, logic disp_valid, issue_disp_t disp, avc_in_t vin, avc_out_t vout);
    // Beats and reads
    if (read_inflight) begin
      if (!read_dead) begin
        beats.push_back(read_data);
        beat_tags.push_back(read_tag);
      end
      read_inflight = 1'b0;
    end
    if (out.opnd_valid && opnd_ready === 1'b1) begin
      void'(beats.pop_front());
      void'(beat_tags.pop_front());
    end
    if (out.rf_read_valid) begin
      read_inflight = 1'b1;
      read_tag = reads[0].tag;
      read_dead = 1'b0;
      void'(reads[0].regs.pop_front());
      if (reads[0].regs.size() == 0) void'(reads.pop_front());
    end

    // Steps taken
    for (int fu = 0; fu < NUM_FUS; fu++) begin
      if (!out.step_valid[fu] || step_ready[fu] !== 1'b1) continue;
      foreach (slots[i]) begin
        sys_issue_slot s = slots[i];
        if (s.disp.tag != out.step[fu].tag || s.freed) continue;
        if (s.disp.dst.kind == DST_STEP) s.reports_owed++;
        if (s.disp.dst.kind inside {DST_END, DST_MASK} && out.step[fu].last) s.reports_owed++;
        s.next_field++;
        if (s.next_field > int'(s.disp.nf_m1)) begin
          s.next_field = 0;
          s.next_group++;
        end
        break;
      end
    end

    // Completion reports
    for (int fu = 0; fu < NUM_FUS; fu++)
      if (vin.cpl_valid[fu] === 1'b1)
        foreach (slots[i])
          if (slots[i].disp.tag == vin.cpl[fu].tag && slots[i].disp.dst.kind != DST_NONE && slots[i].reports_owed > 0) begin
            slots[i].reports_owed--;
            break;
          end

    // Notices
    if (vout.ret_valid === 1'b1)
      foreach (slots[i])
        if (slots[i].disp.tag == vout.ret.tag && slots[i].disp.stag == vout.ret.stag) begin
          slots[i].freed = 1'b1;
          slots.delete(i);
          break;
        end
    if (vout.kill_valid === 1'b1) begin
      for (int i = slots.size() - 1; i >= 0; i--)
        if (vout.kill_mask[slots[i].disp.tag]) begin
          foreach (reads[k]) if (reads[k].slot == slots[i]) reads[k].dead = 1'b1;
          slots.delete(i);
        end
      for (int k = reads.size() - 1; k >= 0; k--) if (reads[k].dead) reads.delete(k);
      for (int k = beats.size() - 1; k >= 0; k--)
        if (vout.kill_mask[beat_tags[k]]) begin
          beats.delete(k);
          beat_tags.delete(k);
        end
      if (read_inflight && vout.kill_mask[read_tag]) read_dead = 1'b1;
    end
    if (vout.ans_event_valid === 1'b1 && vout.ans_event.kind inside {ANS_TRAP, ANS_TRIM})
      stop(vout.ans_event.tag, vout.ans_event.stag,
           vout.ans_event.kind == ANS_TRIM ? int'(vout.ans_event.vl) : int'(vout.ans_event.vstart));
    if (vout.irq_accept_valid === 1'b1 && !vout.irq_accept.after && !vout.irq_accept.idle)
      stop(vout.irq_accept.tag, vout.irq_accept.stag, int'(vout.irq_accept.vstart));

    // Dispatch
    if (disp_valid === 1'b1) add(disp);
  endfunction

  // Drop the steps of groups that start at or above a stop, with the reports of taken ones
  function void stop(vcu_tag_t tag, scalar_tag_t stag, int at);
    foreach (slots[i]) begin
      sys_issue_slot s = slots[i];
      int new_end;
      if (s.disp.tag != tag || s.disp.stag != stag) continue;
      new_end = max2(s.first_group, (at + group_elems(s) - 1) / group_elems(s));
      if (new_end >= s.end_group) return;
      if (s.disp.dst.kind == DST_STEP)
        for (int g = new_end; g < s.end_group; g++)
          if (g < s.next_group) s.reports_owed -= int'(s.disp.nf_m1) + 1;
          else if (g == s.next_group) s.reports_owed -= s.next_field;
      s.end_group = new_end;
      if (s.next_group > new_end || (s.next_group == new_end && s.next_field > 0)) begin
        s.next_group = new_end;
        s.next_field = 0;
      end
      return;
    end
  endfunction

  function void add(issue_disp_t d);
    sys_issue_slot s = new();
    sys_read_job job;
    int per;
    s.disp = d;
    s.order = orders++;
    s.first_group = int'(d.vstart) / elems_per_group(d.eew);
    s.end_group = d.vstart < d.evl ? (int'(d.evl) - 1) / elems_per_group(d.eew) + 1 : s.first_group;
    s.next_group = s.first_group;
    slots.push_back(s);
    if (!(d.fu inside {FU_LOAD, FU_STORE}) || d.vstart >= d.evl) return;
    job = new();
    job.slot = s;
    job.tag = int'(d.tag);
    if (d.masked) job.regs.push_back(0);
    for (int k = 0; k < NUM_SRCS; k++)
      if (d.src[k].kind == SRC_INDEX) begin
        per = elems_per_group(d.src[k].eew);
        for (int g = int'(d.vstart) / per; g <= (int'(d.evl) - 1) / per; g++)
          job.regs.push_back((int'(d.src[k].base) + g) % SYS_REGS);
      end
    if (job.regs.size() > 0) reads.push_back(job);
  endfunction
endclass
