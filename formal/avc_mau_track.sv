// Shadow of the memory address unit's records

module avc_mau_track
  import avc_pkg::*;
  import avc_mau_pkg::*;
// The element count shadows the package size that gives its default.
/* verilator lint_off VARHIDDEN */
#(
    parameter int MAX_ELEMS = avc_pkg::MAX_ELEMS
)
/* verilator lint_on VARHIDDEN */
(
    input logic i_clk,
    input logic i_rst_n,

    // Ports of the block
    input logic                          i_instr_valid,
    input mau_instr_t                    i_instr,
    input logic                          o_instr_ready,
    input logic                          o_tlb_req_valid,
    input tlb_req_t                      o_tlb_req,
    input logic                          i_tlb_req_ready,
    input logic                          i_tlb_rsp_valid,
    input tlb_rsp_t                      i_tlb_rsp,
    input logic        [XLATE_PORTS-1:0] o_xlate_valid,
    input xlate_t      [XLATE_PORTS-1:0] o_xlate,
    input logic                          i_kill_valid,
    input logic        [NUM_ENTRIES-1:0] i_kill_mask,
    input logic                          i_ans_event_valid,
    input answer_t                       i_ans_event,
    input logic                          i_irq_accept_valid,
    input irq_accept_t                   i_irq_accept,
    input logic                          i_rel_valid,
    input release_t                      i_rel,
    input logic                          i_ret_valid,
    input retire_t                       i_ret,
    input logic                          o_mem_valid,
    input mem_access_t                   o_mem,
    input logic                          i_mem_ready,

    // Record allocation and release inside the block
    input logic       i_alloc,
    input rec_idx_t   i_alloc_rec,
    input rec_state_t i_rec_state[NUM_RECORDS],

    // Rules of the environment
    output logic o_instr_stable,
    output logic o_instr_tag_free,
    output logic o_tlb_answer_owed,
    output logic o_mem_ready_legal,
    output logic o_retire_finished,
    output logic o_kill_unreleased,
    output logic o_release_rising,
    output logic o_release_below_stop,
    output logic [NUM_LOOKUPS-1:0] o_tlb_owed,
    output logic [NUM_RECORDS-1:0] o_held,

    // Properties
    output logic o_report_once,
    output logic o_report_complete,
    output logic o_report_cutoff,
    output logic o_access_limits,
    output logic o_access_order,
    output logic o_access_kill,

    // Finish bound
    output logic o_finish_env,
    output logic o_finish_in_time,
    output logic [NUM_RECORDS-1:0] o_finish_done
);

  localparam int OFFSET_W = 8;

  // Element range mask
  function automatic logic [MAX_ELEMS-1:0] range_mask(int unsigned lo, int unsigned hi);
    logic [MAX_ELEMS-1:0] bits;
    for (int e = 0; e < MAX_ELEMS; e++) bits[e] = e >= lo && e <= hi;
    return bits;
  endfunction

  // Contiguous modes, whose pieces hold many elements
  function automatic logic contiguous(mem_mode_e mode);
    return mode == MEM_UNIT || mode == MEM_FOF || mode == MEM_WHOLE || mode == MEM_MASK;
  endfunction

  // Finish bound of a shape in cycles
  // A lookup slot is held for 6 cycles from the walk of its first piece, so with fewer than 6
  // slots every lookup may cost the walk the cycles that the slots lack.
  localparam int SLOT_HOLD = 6;
  localparam int LOOKUP_STALL = (SLOT_HOLD + NUM_LOOKUPS - 1) / NUM_LOOKUPS - 1;

  function automatic logic [15:0] finish_bound(logic [15:0] pieces, logic [15:0] pages,
                                               logic offset);
    return 16'(SLOT_HOLD) + pieces + 16'(LOOKUP_STALL) * pages + (offset ? 16'd3 : 16'd0);
  endfunction

  // Shadow records
  logic [NUM_RECORDS-1:0] held_r;
  vcu_tag_t tag_r[NUM_RECORDS];
  logic [NUM_RECORDS-1:0] store_r;
  logic [NUM_RECORDS-1:0] contiguous_r;
  mem_mode_e mode_r[NUM_RECORDS];
  logic [1:0] width_log2_r[NUM_RECORDS];
  logic [FIELD_W:0] fields_r[NUM_RECORDS];
  logic [VL_W-1:0] vstart_r[NUM_RECORDS];
  logic [VL_W-1:0] evl_r[NUM_RECORDS];
  logic [NUM_RECORDS-1:0] retired_r;
  logic [NUM_RECORDS-1:0] dead_r;
  logic [1:0] kill_age_r[NUM_RECORDS];
  logic [NUM_RECORDS-1:0] stop_valid_r;
  logic [VL_W-1:0] stop_r[NUM_RECORDS];
  logic [VL_W-1:0] release_r[NUM_RECORDS];
  logic [MAX_ELEMS-1:0] reported_r[NUM_RECORDS];
  logic [NUM_RECORDS-1:0] fault_valid_r;
  logic [ELEM_W-1:0] fault_lo_r[NUM_RECORDS];
  logic [NUM_RECORDS-1:0] issued_valid_r;
  logic [ELEM_W:0] issued_hi_r[NUM_RECORDS];
  logic [ELEM_W-1:0] last_elem_r[NUM_RECORDS];
  logic [FIELD_W-1:0] last_field_r[NUM_RECORDS];
  logic [NUM_RECORDS-1:0] passed_r;
  logic [NUM_RECORDS-1:0] older_r[NUM_RECORDS];
  logic [NUM_LOOKUPS-1:0] owed_r;
  logic instr_pending_r;
  mau_instr_t instr_r;

  assign o_tlb_owed = owed_r;
  assign o_held = held_r;

  // Notices applied to the shadow
  logic [NUM_RECORDS-1:0] valid;
  logic [NUM_RECORDS-1:0] live;
  logic [NUM_RECORDS-1:0] fresh;
  logic [NUM_RECORDS-1:0] ret_hit;
  logic [NUM_RECORDS-1:0] kill_hit;
  logic [NUM_RECORDS-1:0] stop_hit;
  logic [NUM_RECORDS-1:0] rel_hit;
  logic [NUM_RECORDS-1:0] freed;

  logic [NUM_RECORDS-1:0] ans_hit;
  logic [NUM_RECORDS-1:0] irq_hit;
  logic ans_stops;
  logic irq_stops;
  logic [VL_W-1:0] ans_value;
  logic [VL_W-1:0] stop_value[NUM_RECORDS];

  always_comb begin
    ans_stops = i_ans_event_valid && (i_ans_event.kind == ANS_TRAP || i_ans_event.kind == ANS_TRIM);
    ans_value = i_ans_event.kind == ANS_TRIM ? i_ans_event.vl : VL_W'(i_ans_event.vstart);
    irq_stops = i_irq_accept_valid && !i_irq_accept.after && !i_irq_accept.idle;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      valid[r] = held_r[r] && i_rec_state[r].valid;
      live[r] = valid[r] && !retired_r[r] && !dead_r[r];
      fresh[r] = i_alloc && i_alloc_rec == rec_idx_t'(r);
      // A record can be freed and taken again in one cycle without its valid bit falling
      freed[r] = held_r[r] && (!i_rec_state[r].valid || fresh[r]);
      ret_hit[r] = i_ret_valid && live[r] && tag_r[r] == i_ret.tag;
      kill_hit[r] = i_kill_valid && live[r] && !ret_hit[r] && i_kill_mask[tag_r[r]];
      ans_hit[r] = ans_stops && (fresh[r] ? i_instr.tag == i_ans_event.tag
          : live[r] && !ret_hit[r] && tag_r[r] == i_ans_event.tag);
      irq_hit[r] = irq_stops && (fresh[r] ? i_instr.tag == i_irq_accept.tag
          : live[r] && !ret_hit[r] && tag_r[r] == i_irq_accept.tag);
      stop_hit[r] = ans_hit[r] || irq_hit[r];
      stop_value[r] = ans_value;
      if (irq_hit[r] && (!ans_hit[r] || VL_W'(i_irq_accept.vstart) < ans_value)) begin
        stop_value[r] = VL_W'(i_irq_accept.vstart);
      end
      rel_hit[r] = i_rel_valid && (fresh[r] ? i_instr.tag == i_rel.tag
          : live[r] && !ret_hit[r] && tag_r[r] == i_rel.tag);
    end
  end

  // Elements held by the presented access
  logic [BLOCK_W-1:0] byte_lo;
  logic [BLOCK_W-1:0] byte_hi;
  logic [OFFSET_W-1:0] offset_hi;
  logic [ELEM_W:0] access_hi;
  rec_idx_t access_rec;

  assign access_rec = o_mem.rec;

  always_comb begin
    byte_lo = '0;
    byte_hi = '0;
    for (int j = BLOCK_BYTES - 1; j >= 0; j--) if (o_mem.bytes[j]) byte_lo = BLOCK_W'(j);
    for (int j = 0; j < BLOCK_BYTES; j++) if (o_mem.bytes[j]) byte_hi = BLOCK_W'(j);
    offset_hi = (OFFSET_W'(o_mem.field) << width_log2_r[access_rec])
        + OFFSET_W'(byte_lo & ((BLOCK_W'(1) << width_log2_r[access_rec]) - BLOCK_W'(1)))
        + OFFSET_W'(byte_hi - byte_lo);
    access_hi = (ELEM_W + 1)'(o_mem.elem);
    if (contiguous_r[access_rec]) begin
      access_hi = access_hi + (ELEM_W + 1)'((offset_hi >> width_log2_r[access_rec])
          / OFFSET_W'(fields_r[access_rec]));
    end
  end

  // Report checks
  logic [XLATE_PORTS-1:0] report_known;
  logic [XLATE_PORTS-1:0] report_fresh;
  rec_idx_t report_rec[XLATE_PORTS];
  logic [MAX_ELEMS-1:0] report_bits[XLATE_PORTS];

  always_comb begin
    for (int p = 0; p < XLATE_PORTS; p++) begin
      report_known[p] = 1'b0;
      report_rec[p]   = '0;
      for (int r = 0; r < NUM_RECORDS; r++) begin
        if (valid[r] && !retired_r[r] && !stop_valid_r[r] && (!dead_r[r] || kill_age_r[r] < 2)
            && tag_r[r] == o_xlate[p].tag) begin
          report_known[p] = 1'b1;
          report_rec[p]   = rec_idx_t'(r);
        end
      end
      report_bits[p] = range_mask(o_xlate[p].lo, o_xlate[p].hi);
      report_fresh[p] = o_xlate[p].lo <= o_xlate[p].hi
          && (!o_xlate[p].fault || o_xlate[p].lo == o_xlate[p].hi)
          && VL_W'(o_xlate[p].lo) >= vstart_r[report_rec[p]]
          && VL_W'(o_xlate[p].hi) < evl_r[report_rec[p]]
          && (report_bits[p] & reported_r[report_rec[p]]) == '0;
    end
  end

  // Merge both ports into each record
  logic [MAX_ELEMS-1:0] report_or[NUM_RECORDS];
  logic [NUM_RECORDS-1:0] report_fault;
  logic [ELEM_W-1:0] report_fault_lo[NUM_RECORDS];

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      report_or[r] = '0;
      report_fault[r] = 1'b0;
      report_fault_lo[r] = fault_lo_r[r];
      for (int p = 0; p < XLATE_PORTS; p++) begin
        if (o_xlate_valid[p] && report_known[p] && report_rec[p] == rec_idx_t'(r)) begin
          report_or[r] = report_or[r] | report_bits[p];
          if (o_xlate[p].fault && (!(fault_valid_r[r] || report_fault[r])
              || o_xlate[p].lo < report_fault_lo[r])) begin
            report_fault[r] = 1'b1;
            report_fault_lo[r] = o_xlate[p].lo;
          end
        end
      end
    end
  end

  always_comb begin
    o_report_cutoff = 1'b1;
    o_report_once   = 1'b1;
    for (int p = 0; p < XLATE_PORTS; p++) begin
      if (o_xlate_valid[p] && !report_known[p]) o_report_cutoff = 1'b0;
      if (o_xlate_valid[p] && report_known[p] && !report_fresh[p]) o_report_once = 1'b0;
    end
    if (o_xlate_valid == '1 && report_known == '1 && report_rec[0] == report_rec[1]
        && (report_bits[0] & report_bits[1]) != '0) begin
      o_report_once = 1'b0;
    end
  end

  // Every element below the lowest reported fault is reported by the time a record is freed
  always_comb begin
    o_report_complete = 1'b1;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      for (int e = 0; e < MAX_ELEMS; e++) begin
        if (freed[r] && !dead_r[r] && !stop_valid_r[r] && VL_W'(e) >= vstart_r[r]
            && VL_W'(e) < evl_r[r] && !reported_r[r][e]
            && !(fault_valid_r[r] && ELEM_W'(e) > fault_lo_r[r])) begin
          o_report_complete = 1'b0;
        end
      end
    end
  end

  // Access checks
  // The limits split into the instruction's own bounds and the reported faults, so that the
  // bounds can be proved on their own.
  logic mem_transfer;
  logic access_within;
  logic access_below_fault;

  assign mem_transfer = o_mem_valid && i_mem_ready;

  always_comb begin
    o_access_kill = !o_mem_valid || (valid[access_rec] && !dead_r[access_rec]
        && !kill_hit[access_rec]);
    access_within = !o_mem_valid || (access_hi < (ELEM_W + 1)'(evl_r[access_rec])
        && (!stop_valid_r[access_rec] || access_hi < (ELEM_W + 1)'(stop_r[access_rec]))
        && (!store_r[access_rec] || access_hi < (ELEM_W + 1)'(release_r[access_rec])));
    access_below_fault = !o_mem_valid || !fault_valid_r[access_rec]
        || access_hi <= (ELEM_W + 1)'(fault_lo_r[access_rec]);
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (valid[r] && issued_valid_r[r] && fault_valid_r[r]
          && issued_hi_r[r] > (ELEM_W + 1)'(fault_lo_r[r])) begin
        access_below_fault = 1'b0;
      end
    end
    o_access_limits = access_within && access_below_fault;
    o_access_order = !mem_transfer || (!passed_r[access_rec] && (!issued_valid_r[access_rec]
        || {o_mem.elem, o_mem.field} > {last_elem_r[access_rec], last_field_r[access_rec]}));
  end

  // Environment rules
  logic [VL_W-1:0] release_next[NUM_RECORDS];
  logic [VL_W-1:0] stop_next[NUM_RECORDS];

  always_comb begin
    o_instr_stable = !instr_pending_r || (i_instr_valid && i_instr == instr_r);
    o_tlb_answer_owed = !i_tlb_rsp_valid || owed_r[i_tlb_rsp.id];
    o_mem_ready_legal = !i_mem_ready || o_mem_valid;
    o_instr_tag_free = 1'b1;
    o_retire_finished = 1'b1;
    o_kill_unreleased = 1'b1;
    o_release_rising = 1'b1;
    o_release_below_stop = 1'b1;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (i_instr_valid && live[r] && !ret_hit[r] && tag_r[r] == i_instr.tag) begin
        o_instr_tag_free = 1'b0;
      end
      if (ret_hit[r] && ((ans_stops && i_ans_event.tag == tag_r[r])
          || (irq_stops && i_irq_accept.tag == tag_r[r]) || (!stop_valid_r[r] && (fault_valid_r[r] || (range_mask(
              vstart_r[r], evl_r[r] - 1'b1
          ) & ~reported_r[r]) != '0)))) begin
        o_retire_finished = 1'b0;
      end
      if (i_kill_valid && live[r] && !ret_hit[r] && i_kill_mask[tag_r[r]] && store_r[r]
          && release_r[r] > vstart_r[r]) begin
        o_kill_unreleased = 1'b0;
      end
      if (rel_hit[r] && !fresh[r] && i_rel.limit < release_r[r]) o_release_rising = 1'b0;

      // Release limit and stop after this cycle's notices
      release_next[r] = fresh[r] ? VL_W'(i_instr.vstart) : release_r[r];
      if (rel_hit[r]) release_next[r] = i_rel.limit;
      stop_next[r] = '1;
      if (stop_valid_r[r] && !fresh[r]) stop_next[r] = stop_r[r];
      if (stop_hit[r] && stop_value[r] < stop_next[r]) stop_next[r] = stop_value[r];
      if (!fresh[r] && !live[r]) begin
        release_next[r] = '0;
        stop_next[r] = '1;
      end
      if (release_next[r] > stop_next[r] || (fault_valid_r[r] && !fresh[r]
          && release_next[r] > VL_W'(fault_lo_r[r]))) begin
        o_release_below_stop = 1'b0;
      end
    end
  end

  // Update the shadow
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      owed_r <= '0;
      instr_pending_r <= 1'b0;
      retired_r <= '0;
      dead_r <= '0;
      stop_valid_r <= '0;
      fault_valid_r <= '0;
      issued_valid_r <= '0;
      passed_r <= '0;
    end else begin
      instr_pending_r <= i_instr_valid && !o_instr_ready
          && !(i_kill_valid && i_kill_mask[i_instr.tag]);

      // Lookups owed by the TLB
      for (int id = 0; id < NUM_LOOKUPS; id++) begin
        if (i_tlb_rsp_valid && i_tlb_rsp.id == lookup_id_t'(id)) owed_r[id] <= 1'b0;
        if (o_tlb_req_valid && i_tlb_req_ready && o_tlb_req.id == lookup_id_t'(id)) begin
          owed_r[id] <= 1'b1;
        end
      end

      for (int r = 0; r < NUM_RECORDS; r++) begin
        if (freed[r]) held_r[r] <= 1'b0;
        if (ret_hit[r]) retired_r[r] <= 1'b1;
        if (kill_hit[r]) begin
          dead_r[r] <= 1'b1;
          kill_age_r[r] <= '0;
        end else if (kill_age_r[r] != '1) begin
          kill_age_r[r] <= kill_age_r[r] + 1'b1;
        end
        if (stop_hit[r] && (!stop_valid_r[r] || stop_value[r] < stop_r[r])) begin
          stop_valid_r[r] <= 1'b1;
          stop_r[r] <= stop_value[r];
        end
        if (rel_hit[r]) release_r[r] <= i_rel.limit;
        // Reports
        reported_r[r] <= reported_r[r] | report_or[r];
        if (report_fault[r]) begin
          fault_valid_r[r] <= 1'b1;
          fault_lo_r[r] <= report_fault_lo[r];
        end

        // Accesses
        if (mem_transfer && access_rec == rec_idx_t'(r)) begin
          issued_valid_r[r] <= 1'b1;
          if (!issued_valid_r[r] || access_hi > issued_hi_r[r]) issued_hi_r[r] <= access_hi;
          last_elem_r[r]  <= o_mem.elem;
          last_field_r[r] <= o_mem.field;
        end
        if (mem_transfer && valid[r] && older_r[access_rec][r]) passed_r[r] <= 1'b1;

        // New record, older than nothing yet and younger than every held one
        if (fresh[r]) begin
          held_r[r] <= 1'b1;
          tag_r[r] <= i_instr.tag;
          store_r[r] <= i_instr.store;
          contiguous_r[r] <= contiguous(i_instr.mem_mode);
          mode_r[r] <= i_instr.mem_mode;
          width_log2_r[r] <= i_instr.eew;
          fields_r[r] <= (FIELD_W + 1)'(i_instr.nf_m1) + 1'b1;
          vstart_r[r] <= VL_W'(i_instr.vstart);
          evl_r[r] <= i_instr.evl;
          retired_r[r] <= 1'b0;
          dead_r[r] <= 1'b0;
          kill_age_r[r] <= '1;
          stop_valid_r[r] <= stop_hit[r];
          stop_r[r] <= stop_value[r];
          release_r[r] <= rel_hit[r] ? i_rel.limit : VL_W'(i_instr.vstart);
          reported_r[r] <= '0;
          fault_valid_r[r] <= 1'b0;
          issued_valid_r[r] <= 1'b0;
          passed_r[r] <= 1'b0;
          for (int s = 0; s < NUM_RECORDS; s++) older_r[r][s] <= valid[s] && s != r;
        end
        for (int s = 0; s < NUM_RECORDS; s++) if (fresh[s] && s != r) older_r[r][s] <= 1'b0;
      end
    end
    instr_r <= i_instr;
  end

  // Finish bound
  // A record counts the cycles from the later of its transfer and the finish of every record
  // ahead of it. It is clean while every cycle since its transfer met the conditions of the bound,
  // and a clean record must finish within the bound of its shape.
  localparam int COUNT_W = 12;
  localparam int SHAPE_W = 16;

  logic [NUM_RECORDS-1:0] clean_r;
  logic [NUM_RECORDS-1:0] last_done_r;
  logic [NUM_RECORDS-1:0] finished_r;
  logic [COUNT_W-1:0] finish_count_r[NUM_RECORDS];
  logic [SHAPE_W-1:0] finish_bound_r[NUM_RECORDS];
  logic [SHAPE_W-1:0] pieces_r[NUM_RECORDS];
  logic [SHAPE_W-1:0] pages_r[NUM_RECORDS];

  // Pieces and page lookups of the presented instruction
  // Contiguous modes count the blocks and pages of their byte span. A strided segment counts
  // the blocks of each segment, and every strided element or segment counts as a lookup of its
  // own, plus one when it crosses a page.
  logic [FIELD_W+1:0] seg_fields;
  logic [6:0] seg_bytes;
  logic [VL_W-1:0] elem_count;
  logic [PAGE_W-1:0] span_low;
  logic [SHAPE_W+5:0] span_bytes;
  logic [SHAPE_W-1:0] instr_pieces;
  logic [SHAPE_W-1:0] instr_pages;
  logic [SHAPE_W-1:0] instr_bound;
  logic instr_aligned;

  always_comb begin
    logic [PAGE_W-1:0] seg_low;
    seg_fields = (i_instr.mem_mode == MEM_WHOLE || i_instr.mem_mode == MEM_MASK) ? (FIELD_W + 2)'(1)
        : (FIELD_W + 2)'(i_instr.nf_m1) + 1'b1;
    seg_bytes = 7'(seg_fields) << i_instr.eew;
    elem_count = i_instr.evl - VL_W'(i_instr.vstart);
    span_low = i_instr.base[PAGE_W-1:0] + PAGE_W'(i_instr.vstart) * PAGE_W'(seg_bytes);
    span_bytes = (SHAPE_W + 6)'(elem_count) * (SHAPE_W + 6)'(seg_bytes);
    if (contiguous(i_instr.mem_mode)) begin
      instr_pieces = SHAPE_W'(((SHAPE_W + 6)'(span_low[BLOCK_W-1:0]) + span_bytes - 1'b1) >> BLOCK_W)
          + 1'b1;
      instr_pages = SHAPE_W'(((SHAPE_W + 6)'(span_low) + span_bytes - 1'b1) >> PAGE_W) + 1'b1;
    end else begin
      instr_pieces = '0;
      instr_pages = '0;
      for (int e = 0; e < MAX_ELEMS; e++) begin
        if (VL_W'(e) >= VL_W'(i_instr.vstart) && VL_W'(e) < i_instr.evl) begin
          seg_low = i_instr.base[PAGE_W-1:0] + PAGE_W'(e) * i_instr.stride[PAGE_W-1:0];
          instr_pieces = instr_pieces + SHAPE_W'(((BLOCK_W + 2)'(seg_low[BLOCK_W-1:0])
              + (BLOCK_W + 2)'(seg_bytes) - 1'b1) >> BLOCK_W) + 1'b1;
          instr_pages = instr_pages + SHAPE_W'(((PAGE_W + 1)'(seg_low) + (PAGE_W + 1)'(seg_bytes)
              - 1'b1) >> PAGE_W) + 1'b1;
        end
      end
    end
    instr_aligned = (i_instr.base[2:0] & ((3'd1 << i_instr.eew) - 1'b1)) == '0
        && (i_instr.mem_mode != MEM_STRIDED
        || (i_instr.stride[2:0] & ((3'd1 << i_instr.eew) - 1'b1)) == '0);
    instr_bound = finish_bound(instr_pieces, instr_pages, i_instr.vstart != '0);
  end

  // Conditions of the bound in this cycle
  // Every request is taken and answered without a fault in the next cycle, memory takes every
  // access, and no kill or stop arrives. A new record must be neither masked nor indexed, must
  // be aligned and, for a store, must be released up to evl in its transfer cycle.
  logic env_ok;
  logic [NUM_RECORDS-1:0] shape_ok;

  always_comb begin
    env_ok = (!o_tlb_req_valid || i_tlb_req_ready)
        && (owed_r == '0 || (i_tlb_rsp_valid && owed_r == (NUM_LOOKUPS'(1) << i_tlb_rsp.id)))
        && (!i_tlb_rsp_valid || !i_tlb_rsp.fault) && (!o_mem_valid || i_mem_ready)
        && !i_kill_valid && !ans_stops && !irq_stops;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      shape_ok[r] = !i_instr.masked && i_instr.mem_mode != MEM_INDEXED && instr_aligned
          && (!i_instr.store || release_next[r] >= i_instr.evl);
    end
    o_finish_env = env_ok && (!i_alloc || shape_ok[i_alloc_rec]);
  end

  // Finish of each record after this cycle's reports and accesses
  logic [NUM_RECORDS-1:0] finished_next;
  logic [NUM_RECORDS-1:0] ahead_next;

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      finished_next[r] = held_r[r] && !fresh[r] && (range_mask(vstart_r[r], evl_r[r] - 1'b1)
          & ~(reported_r[r] | report_or[r])) == '0 && (last_done_r[r]
          || (mem_transfer && access_rec == rec_idx_t'(r) && o_mem.last));
    end
    for (int r = 0; r < NUM_RECORDS; r++) begin
      ahead_next[r] = 1'b0;
      for (int s = 0; s < NUM_RECORDS; s++) begin
        if (s != r && held_r[s] && !freed[s] && !finished_next[s]
            && (fresh[r] || older_r[r][s])) begin
          ahead_next[r] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    o_finish_in_time = 1'b1;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (valid[r] && clean_r[r] && !finished_r[r]
          && SHAPE_W'(finish_count_r[r]) > finish_bound_r[r]) begin
        o_finish_in_time = 1'b0;
      end
      o_finish_done[r] = valid[r] && clean_r[r] && !finished_r[r] && finished_next[r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clean_r <= '0;
      last_done_r <= '0;
      finished_r <= '0;
    end else begin
      for (int r = 0; r < NUM_RECORDS; r++) begin
        if (fresh[r]) begin
          clean_r[r] <= env_ok && shape_ok[r];
          last_done_r[r] <= 1'b0;
          finished_r[r] <= 1'b0;
          finish_count_r[r] <= ahead_next[r] ? '0 : COUNT_W'(1);
          finish_bound_r[r] <= instr_bound;
          pieces_r[r] <= instr_pieces;
          pages_r[r] <= instr_pages;
        end else begin
          if (!env_ok) clean_r[r] <= 1'b0;
          if (mem_transfer && access_rec == rec_idx_t'(r) && o_mem.last) last_done_r[r] <= 1'b1;
          finished_r[r] <= finished_next[r];
          if (ahead_next[r]) finish_count_r[r] <= '0;
          else if (finish_count_r[r] != '1) finish_count_r[r] <= finish_count_r[r] + 1'b1;
        end
      end
    end
  end

endmodule
