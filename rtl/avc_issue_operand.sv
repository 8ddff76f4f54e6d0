// Lane issue operand reads

module avc_issue_operand
  import avc_pkg::*;
  import avc_issue_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input vcu_tag_t   i_alloc_tag,
    input logic       i_alloc_job_valid,
    input issue_job_t i_alloc_job,

    input logic                   i_kill_valid,
    input logic [NUM_ENTRIES-1:0] i_kill_mask,
    input logic                   i_ret_valid,
    input vcu_tag_t               i_ret_tag,

    input logic [NUM_ENTRIES-1:0] i_entry_cut,
    input logic [NUM_ENTRIES-1:0] i_entry_free,

    output logic     o_read_cand_valid,
    output vcu_tag_t o_read_cand_tag,
    output logic     o_read_cand_live,
    output vreg_t    o_read_cand_reg,
    input  logic     i_read_hold,

    output logic     o_read_fire,
    output vcu_tag_t o_read_tag,
    output vreg_t    o_read_reg,

    output logic             o_rf_read_valid,
    output vreg_t            o_rf_read_reg,
    input  logic  [VLEN-1:0] i_rf_read_data,

    output logic                      o_opnd_valid,
    output avc_mau_pkg::mau_operand_t o_opnd,
    input  logic                      i_opnd_ready,

    output logic [ISSUE_ERR_W-1:0] o_error
);

  localparam int JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam int BEAT_SLOT_W = $clog2(BEAT_DEPTH);
  localparam int BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int JOB_BITS = $bits(issue_job_t);
  localparam int BEAT_BITS = $bits(avc_mau_pkg::mau_operand_t);
  localparam int JOB_CTRL_BITS = 4 * JOB_DEPTH - 1 + 2 * (JOB_PTR_W + 1) + JOB_BITS + 2 + GROUP_W;
  localparam int BEAT_CTRL_BITS = 2 * BEAT_DEPTH + BEAT_SLOT_W + BEAT_COUNT_W + 2 + TAG_W;

  // Ring pointers
  // The job pointers carry a wrap bit, so that a full ring and an empty one differ. The beat
  // ring has three slots, so it keeps a head slot and a count instead.
  typedef logic [JOB_PTR_W:0] job_ptr_t;
  typedef logic [JOB_PTR_W-1:0] job_slot_t;
  typedef logic [JOB_DEPTH-1:0] job_mask_t;
  typedef logic [BEAT_SLOT_W-1:0] beat_slot_t;
  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;
  typedef logic [BEAT_DEPTH-1:0] beat_mask_t;

  // Check the job ring depth
  if (JOB_DEPTH != 2 ** JOB_PTR_W) begin : g_job_depth_check
    $error("JOB_DEPTH must be a power of two for the wrap bit of the job pointers");
  end

  // Job ring
  // The head is also kept one-hot and as a mask of the slots at and below it, and the head job's
  // payload is copied into its own register, so the read, the board's hold and the search for
  // holes start from registers and not from a 32-way select or a pointer compare.
  job_ptr_t job_head_r;
  job_mask_t head_onehot_r;
  logic [JOB_DEPTH-2:0] head_low_r;
  job_mask_t head_fill;
  issue_job_t head_job_r;
  job_ptr_t job_tail_r;
  job_mask_t job_valid_r;
  job_mask_t job_live_r;
  issue_job_t job_r[JOB_DEPTH];

  // Read position inside the head job
  logic mask_done_r;
  logic index_started_r;
  logic [GROUP_W-1:0] index_next_r;

  // Read in flight, whose data arrives in this cycle
  logic flight_valid_r;
  logic flight_live_r;
  vcu_tag_t flight_tag_r;

  // Beat ring
  beat_slot_t beat_head_r;
  beat_count_t beat_count_r;
  beat_mask_t beat_valid_r;
  beat_mask_t beat_live_r;
  avc_mau_pkg::mau_operand_t beat_r[BEAT_DEPTH];

  // Step a beat slot around the ring
  function automatic beat_slot_t beat_slot_add(beat_slot_t slot, beat_count_t steps);
    int sum;
    sum = int'(slot) + int'(steps);
    if (sum >= BEAT_DEPTH) sum -= BEAT_DEPTH;
    return beat_slot_t'(sum);
  endfunction

  // Keep the highest set bit, with a prefix OR of log depth
  function automatic job_mask_t highest_bit(job_mask_t bits);
    job_mask_t above;
    above = bits >> 1;
    for (int shift = 1; shift < JOB_DEPTH; shift *= 2) above |= above >> shift;
    return bits & ~above;
  endfunction

  // Set every bit at and below the set bits
  function automatic job_mask_t fill_down(job_mask_t bits);
    job_mask_t filled;
    filled = bits;
    for (int shift = 1; shift < JOB_DEPTH; shift *= 2) filled |= filled >> shift;
    return filled;
  endfunction

  // Set every bit at and above the set bits
  function automatic job_mask_t fill_up(job_mask_t bits);
    job_mask_t filled;
    filled = bits;
    for (int shift = 1; shift < JOB_DEPTH; shift *= 2) filled |= filled << shift;
    return filled;
  endfunction

  // Move every slot's bit one slot towards the young end
  function automatic job_mask_t rotate_up(job_mask_t bits);
    return {bits[JOB_DEPTH-2:0], bits[JOB_DEPTH-1]};
  endfunction

  // Match the kill broadcast and the retire record by VCU tag
  // The kill is taken from the ports rather than from the table's cut, so the retire record's
  // scalar-tag match stays off the rollback. Only live jobs are killed, and a tag that the
  // retire record names in the same cycle is freed and not killed, because a kill in that cycle
  // names the instruction in the dispatch stage.
  logic [NUM_ENTRIES-1:0] tag_kill;
  logic [NUM_ENTRIES-1:0] tag_drop;

  always_comb begin
    for (int t = 0; t < NUM_ENTRIES; t++) begin
      tag_kill[t] = i_kill_valid && i_kill_mask[t] && !(i_ret_valid && i_ret_tag == vcu_tag_t'(t));
    end
  end

  // Find the cuts that the kill above misses
  // These are a replaced entry (IERR_REPLACE) and a killed entry whose tag a retire record of
  // another scalar tag names, and the VCU sends neither. Their jobs and beats lose their valid
  // bits in this cycle, so nothing of them is read or presented from the next cycle. Their slots
  // are closed in the same cycle when they can be (see below), and any other stays as a hole and
  // is taken back from the next cycle.
  assign tag_drop = i_entry_cut & ~i_entry_free & ~tag_kill;

  // Apply the notices to the jobs
  // A retire record clears the live bit of its tag's job, whose reads continue.
  job_ptr_t job_count;
  job_slot_t job_head_slot;
  job_slot_t job_last_slot;
  job_mask_t job_free;
  job_mask_t job_kill;
  job_mask_t job_drop;

  assign job_count = job_tail_r - job_head_r;
  assign job_head_slot = job_head_r[JOB_PTR_W-1:0];
  assign job_last_slot = job_tail_r[JOB_PTR_W-1:0] - job_slot_t'(1);

  always_comb begin
    for (int j = 0; j < JOB_DEPTH; j++) begin
      job_free[j] = job_live_r[j] && i_entry_free[job_r[j].tag];
      job_kill[j] = job_live_r[j] && tag_kill[job_r[j].tag];
      job_drop[j] = job_live_r[j] && tag_drop[job_r[j].tag];
    end
  end

  // Form the next read of the head job
  issue_job_t head_job;
  logic head_valid;
  logic head_live;
  logic head_hole;
  logic read_mask;
  logic [GROUP_W-1:0] read_index;
  vreg_t read_reg;
  logic read_last;

  assign head_job   = head_job_r;
  assign head_valid = (job_valid_r & head_onehot_r) != '0;
  assign head_live  = (job_live_r & head_onehot_r) != '0;
  assign head_hole  = job_count != '0 && !head_valid;

  assign read_mask  = head_job.masked && !mask_done_r;
  assign read_index = index_started_r ? index_next_r : head_job.index_first;
  assign read_reg   = read_mask ? '0 : head_job.index_base + vreg_t'(read_index);
  assign read_last  = read_mask ? !head_job.indexed : read_index == head_job.index_last;

  // Find a mask read whose register the job reads again as an index register
  // Only the later read is reported to the board, so v0 stays in the entry's operand reads
  // until its last read. The index range of a malformed shape can wrap past index group 7, so
  // the offset of v0 is compared by its distance from the first index group, modulo 8.
  vreg_t mask_offset;
  logic [GROUP_W-1:0] mask_distance;
  logic [GROUP_W-1:0] index_span;
  logic mask_again;

  assign mask_offset = '0 - head_job.index_base;
  assign mask_distance = GROUP_W'(mask_offset) - head_job.index_first;
  assign index_span = head_job.index_last - head_job.index_first;
  assign mask_again = read_mask && head_job.indexed && mask_offset < vreg_t'(GROUP_REGS)
      && mask_distance <= index_span;

  assign o_read_cand_valid = head_valid;
  assign o_read_cand_tag = head_job.tag;
  assign o_read_cand_live = head_live;
  assign o_read_cand_reg = read_reg;

  // Count the beat slots taken, with the read in flight
  // The count is the one at the start of the cycle, and a beat that leaves in this cycle is not
  // counted, so the MAU's ready never reaches the read. With three slots one beat a cycle still
  // flows: one beat presented, one read in flight and one read now.
  logic room;

  assign room = int'(beat_count_r) + int'(flight_valid_r) < BEAT_DEPTH;

  // Make the read
  // The board's hold counts only while the job's entry is in the block. No read is reported to
  // the board for an entry that leaves in this cycle, because a dispatch can give its tag to a
  // new entry whose operand reads must stay marked.
  logic read;

  assign read = i_rst_n && head_valid && room && !(head_live && i_read_hold);

  assign o_rf_read_valid = read;
  assign o_rf_read_reg = read_reg;
  assign o_read_fire = read && head_live && !i_entry_cut[head_job.tag] && !mask_again;
  assign o_read_tag = head_job.tag;
  assign o_read_reg = read_reg;

  // Pop the head job after its last read, or when it is a hole or killed
  // A dropped head job that is not closed at once stays for one more cycle as a hole.
  logic head_free;
  logic head_kill;
  logic head_drop;
  logic job_pop;

  assign head_free = head_live && i_entry_free[head_job.tag];
  assign head_kill = head_live && tag_kill[head_job.tag];
  assign head_drop = head_live && tag_drop[head_job.tag];
  assign job_pop = (read && read_last) || head_hole || head_kill;

  // Roll the tail back over killed jobs at the young end
  // Kills name the youngest live jobs, so the killed jobs behind the head normally end at the
  // tail and their slots are reused at once. Killed jobs anywhere else stay as holes. The tail
  // moves to the first slot of the killed run, found as the killed slot whose neighbour on the
  // old side is not killed. Counting the killed jobs instead would put an adder tree on the
  // push.
  job_mask_t job_kill_rest;
  job_mask_t job_kill_start;
  logic job_kill_suffix;
  logic job_rollback;
  job_slot_t job_start_slot;

  always_comb begin
    job_kill_rest = job_kill & ~head_onehot_r;
    job_kill_suffix = 1'b1;
    job_start_slot = '0;
    for (int j = 0; j < JOB_DEPTH; j++) begin
      if (job_kill_rest[j] && job_slot_t'(j) != job_last_slot
          && !job_kill_rest[(j+1)%JOB_DEPTH]) begin
        job_kill_suffix = 1'b0;
      end
      job_kill_start[j] = job_kill_rest[j] && !job_kill_rest[(j+JOB_DEPTH-1)%JOB_DEPTH];
      if (job_kill_start[j]) job_start_slot |= job_slot_t'(j);
    end
  end

  assign job_rollback = job_kill_suffix && job_kill_rest != '0;

  // Find the run of holes at the young end
  // A kill across a hole that a dropped job left is not a suffix, so its jobs become holes too.
  // The tail is trimmed back over such a run in a later cycle, before a new job can land behind
  // it. The run starts after the youngest valid slot or the head, searched down from the last
  // slot and then down from the top. Slots outside the ring never stop the search, because the
  // head comes first.
  job_mask_t job_below_last;
  job_mask_t trim_stop;
  job_mask_t trim_stop_low;
  job_mask_t trim_stop_top;
  job_mask_t trim_start;
  logic trim_low;
  logic trim_hole;
  logic job_trim;
  job_slot_t trim_slot;
  job_ptr_t job_last;
  job_ptr_t trim_ptr;

  always_comb begin
    for (int j = 0; j < JOB_DEPTH; j++) job_below_last[j] = job_slot_t'(j) <= job_last_slot;
  end

  assign trim_stop = job_valid_r | head_onehot_r;
  assign trim_stop_low = trim_stop & job_below_last;
  assign trim_low = trim_stop_low != '0;
  assign trim_stop_top = highest_bit(trim_low ? trim_stop_low : trim_stop);
  assign trim_start = {trim_stop_top[JOB_DEPTH-2:0], trim_stop_top[JOB_DEPTH-1]};
  assign trim_hole = job_count > job_ptr_t'(1) && !job_valid_r[job_last_slot];
  assign job_trim = trim_hole && !job_rollback;

  always_comb begin
    trim_slot = '0;
    for (int j = 0; j < JOB_DEPTH; j++) begin
      if (trim_start[j]) trim_slot |= job_slot_t'(j);
    end
  end

  // Take the run's lap from the last slot, one lap back when it starts above the last slot
  assign job_last = job_tail_r - job_ptr_t'(1);
  assign trim_ptr = {job_last[JOB_PTR_W] ^ (!trim_low && !trim_stop_top[JOB_DEPTH-1]), trim_slot};

  // Move the tail to the first slot of the killed run or of the hole run
  // The killed run's wrap bit is taken from the head, because the run lies behind it.
  job_ptr_t job_tail_cut;

  always_comb begin
    if (job_rollback) begin
      job_tail_cut = {job_head_r[JOB_PTR_W] ^ (job_start_slot < job_head_slot), job_start_slot};
    end else if (job_trim) begin
      job_tail_cut = trim_ptr;
    end else begin
      job_tail_cut = job_tail_r;
    end
  end

  // Close one place of a dropped job behind the head
  // The jobs from the head up to the place move one slot towards the young end and the head
  // follows, so the tail, the push and the rollback are left alone. The place is the oldest hole
  // behind the head while the youngest job is valid or, when there is none, the job that a
  // replacing dispatch drops in this cycle, found by the dispatch-stage tag. Both are known from
  // registers, so the drop itself only enables the move. A replaced job is closed at once because
  // its replacement can need the slot in the same cycle, unless a kill of a job, a trim or a hole
  // at the head changes the ring, and it then stays as a hole for a later cycle. A hole waits
  // only for a kill of a job, and a run of holes at the young end is left to the trim.
  job_mask_t next_onehot;
  job_mask_t next2_onehot;
  job_mask_t free_above;
  job_mask_t free_below;
  job_mask_t free_above_under;
  job_mask_t free_below_under;
  job_mask_t hole_range;
  job_mask_t drop_cand;
  job_mask_t drop_fill;
  job_mask_t drop_range;
  job_mask_t close_move;
  logic [NUM_ENTRIES-1:0] live_job_tags;
  logic job_killed;
  logic hole_middle;
  logic close_hole;
  logic close_drop;
  logic close;
  logic close_at_head;
  logic close_next;

  assign head_fill = {head_onehot_r[JOB_DEPTH-1], head_low_r};
  assign next_onehot = rotate_up(head_onehot_r);
  assign next2_onehot = rotate_up(next_onehot);

  always_comb begin
    live_job_tags = '0;
    for (int j = 0; j < JOB_DEPTH; j++) begin
      drop_cand[j] = job_live_r[j] && job_r[j].tag == i_alloc_tag;
      if (job_live_r[j]) live_job_tags[job_r[j].tag] = 1'b1;
    end
  end

  // Find a kill that names a job in the ring
  assign job_killed = (tag_kill & live_job_tags) != '0;

  // Take the slots from the head up to the first slot without a valid job, searched up from the
  // head and then up from slot 0
  // That slot is a hole in the middle when the youngest job is valid and lies beyond it.
  assign free_above = ~job_valid_r & ~head_fill;
  assign free_below = ~job_valid_r & head_fill & ~head_onehot_r;
  assign free_above_under = fill_up(free_above << 1);
  assign free_below_under = fill_up(free_below << 1);

  assign hole_range = free_above != '0 ? ~head_fill & ~free_above_under
      : ~head_fill | ~free_below_under;
  assign hole_middle = job_count > job_ptr_t'(1) && job_valid_r[job_last_slot]
      && !hole_range[job_last_slot];

  // Take the slots from the head up to the replaced job
  assign drop_fill = fill_down(drop_cand);
  assign drop_range = (drop_cand & head_fill & ~head_onehot_r) != '0
      ? ~head_fill | drop_fill : ~head_fill & drop_fill;

  assign close_hole = hole_middle && !job_killed;
  assign close_drop = !hole_middle && drop_cand != '0 && tag_drop[i_alloc_tag] && !job_killed
      && !trim_hole && !head_hole;
  assign close = close_hole || close_drop;
  assign close_at_head = close_drop && (drop_cand & head_onehot_r) != '0;
  assign close_next = hole_middle ? (~job_valid_r & next_onehot) != '0
      : (drop_cand & next_onehot) != '0;
  assign close_move = (hole_middle ? hole_range : drop_range) & {JOB_DEPTH{close}};

  // Step the head past its job, past the closed place, or both
  logic head_leave;
  logic head_shift;
  job_mask_t head_vacate;

  assign head_leave = job_pop || close_at_head;
  assign head_shift = close && !close_at_head;
  assign head_vacate = head_onehot_r & {JOB_DEPTH{head_leave || head_shift}};

  // Push the new job
  // The full check ignores this cycle's pop, which keeps the read out of the push path.
  logic job_full;
  logic push;
  job_mask_t push_onehot;

  assign job_full = job_count == job_ptr_t'(JOB_DEPTH) && !job_rollback && !job_trim && !head_hole
      && !close;
  assign push = i_alloc_job_valid && !job_full;

  always_comb begin
    for (int j = 0; j < JOB_DEPTH; j++) begin
      if (job_rollback) push_onehot[j] = push && job_kill_start[j];
      else if (job_trim) push_onehot[j] = push && trim_start[j];
      else push_onehot[j] = push && job_tail_r[JOB_PTR_W-1:0] == job_slot_t'(j);
    end
  end

  // Follow the head job's payload
  // The copy takes the new job when the push lands in the head slot of the next cycle, which is
  // found from the causes of the push slot rather than from the push one-hot. A push reaches the
  // head slot only into an empty ring. It reaches the slot behind the head only behind a lone
  // head job, at the first slot of a hole run, or at the first slot of a killed run, and the
  // ring is never full then. The last case is taken whenever the slot behind the head is killed,
  // without the suffix check, which keeps that check off the copy. When the push lands elsewhere,
  // that slot is a hole in the next cycle, and the copy of a hole is never read. A closed place
  // moves the head job with the head, and when the head job also leaves, the new head is the job
  // behind it, or the one after that when the place was next to the head.
  issue_job_t next_job;
  issue_job_t next2_job;
  logic next_kill;
  logic push_at_head;
  logic push_at_next;
  logic push_at_next2;
  issue_job_t head_job_popped;
  issue_job_t head_job_kept;
  issue_job_t head_job_nxt;

  always_comb begin
    next_job  = '0;
    next2_job = '0;
    for (int j = 0; j < JOB_DEPTH; j++) begin
      if (next_onehot[j]) next_job |= job_r[j];
      if (next2_onehot[j]) next2_job |= job_r[j];
    end
  end

  assign next_kill = (job_live_r & next_onehot) != '0 && tag_kill[next_job.tag];

  always_comb begin
    push_at_head = i_alloc_job_valid && job_count == '0;
    push_at_next = i_alloc_job_valid && (next_kill || job_count == job_ptr_t'(1)
                                         || (trim_hole && (trim_start & next_onehot) != '0));
    push_at_next2 = i_alloc_job_valid && job_count == job_ptr_t'(2);
    if (head_shift && close_next) head_job_popped = push_at_next2 ? i_alloc_job : next2_job;
    else if (push_at_next && !head_shift) head_job_popped = i_alloc_job;
    else head_job_popped = next_job;
    if (head_shift) head_job_kept = head_job_r;
    else if (close_at_head) head_job_kept = push_at_next ? i_alloc_job : next_job;
    else head_job_kept = push_at_head ? i_alloc_job : head_job_r;
    head_job_nxt = job_pop ? head_job_popped : head_job_kept;
  end

  // Store the job payloads
  // A slot takes the job below it when a place is closed, and the new job otherwise.
  for (genvar j = 0; j < JOB_DEPTH; j++) begin : g_job
    logic gclk;
    issue_job_t job_slot_r;

    avc_clock_gate #(
        .FLOPS(JOB_BITS)
    ) u_gate (
        .i_clk    (i_clk),
        .i_enable (push_onehot[j] || close_move[j]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    always_ff @(posedge gclk) begin
      job_slot_r <= close_move[j] ? job_r[(j+JOB_DEPTH-1)%JOB_DEPTH] : i_alloc_job;
    end

    assign job_r[j] = job_slot_r;
  end

  // Update the job ring and the read position
  logic job_gclk;
  job_mask_t head_pop;
  job_mask_t valid_kept;
  job_mask_t live_kept;
  job_mask_t valid_nxt;
  job_mask_t live_nxt;
  job_ptr_t head_step;

  assign head_pop = head_onehot_r & {JOB_DEPTH{head_leave}};
  assign valid_kept = job_valid_r & ~job_kill & ~job_drop & ~head_pop;
  assign live_kept = job_live_r & ~job_free & ~job_kill & ~job_drop & ~head_pop;
  assign valid_nxt = (close_move & rotate_up(valid_kept)) | (~close_move & valid_kept & ~head_vacate)
      | push_onehot;
  assign live_nxt = (close_move & rotate_up(live_kept)) | (~close_move & live_kept & ~head_vacate)
      | push_onehot;
  assign head_step = job_ptr_t'(head_leave) + job_ptr_t'(head_shift);

  // Follow the head's mask, which starts again from slot 0 when the head wraps
  logic [JOB_DEPTH-2:0] next_low;
  logic [JOB_DEPTH-2:0] next2_low;

  assign next_low = next_onehot[JOB_DEPTH-2:0] | (next_onehot[0] ? '0 : head_low_r);
  assign next2_low = next2_onehot[JOB_DEPTH-2:0] | (next2_onehot[0] ? '0 : next_low);

  avc_clock_gate #(
      .FLOPS(JOB_CTRL_BITS)
  ) u_job_gate (
      .i_clk    (i_clk),
      .i_enable (!i_rst_n || i_alloc_job_valid || job_count != '0),
      .i_test_en(i_test_en),
      .o_gclk   (job_gclk)
  );

  always_ff @(posedge job_gclk) begin
    if (!i_rst_n) begin
      job_head_r <= '0;
      head_onehot_r <= job_mask_t'(1);
      head_low_r <= (JOB_DEPTH - 1)'(1);
      head_job_r <= '0;
      job_tail_r <= '0;
      job_valid_r <= '0;
      job_live_r <= '0;
      mask_done_r <= 1'b0;
      index_started_r <= 1'b0;
      index_next_r <= '0;
    end else begin
      job_head_r  <= job_head_r + head_step;
      if (head_leave && head_shift) begin
        head_onehot_r <= next2_onehot;
        head_low_r <= next2_low;
      end else if (head_leave || head_shift) begin
        head_onehot_r <= next_onehot;
        head_low_r <= next_low;
      end
      head_job_r  <= head_job_nxt;
      job_tail_r  <= job_tail_cut + job_ptr_t'(push);
      job_valid_r <= valid_nxt;
      job_live_r  <= live_nxt;
      if (head_leave) begin
        mask_done_r <= 1'b0;
        index_started_r <= 1'b0;
      end else if (read && read_mask) begin
        mask_done_r <= 1'b1;
      end else if (read) begin
        index_started_r <= 1'b1;
        index_next_r <= read_index + GROUP_W'(1);
      end
    end
  end

  // Apply the notices to the read in flight and the beats
  logic flight_kill;
  logic flight_drop;
  beat_mask_t beat_free;
  beat_mask_t beat_kill;
  beat_mask_t beat_drop;

  assign flight_kill = flight_valid_r && flight_live_r && tag_kill[flight_tag_r];
  assign flight_drop = flight_valid_r && flight_live_r && tag_drop[flight_tag_r];

  always_comb begin
    for (int e = 0; e < BEAT_DEPTH; e++) begin
      beat_free[e] = beat_live_r[e] && i_entry_free[beat_r[e].tag];
      beat_kill[e] = beat_live_r[e] && tag_kill[beat_r[e].tag];
      beat_drop[e] = beat_live_r[e] && tag_drop[beat_r[e].tag];
    end
  end

  // Present the head beat
  // The slots are selected one-hot, because a two-bit slot number also names a fourth slot.
  beat_mask_t beat_head_onehot;
  logic beat_head_valid;
  logic beat_take;

  always_comb begin
    o_opnd = '0;
    for (int e = 0; e < BEAT_DEPTH; e++) begin
      beat_head_onehot[e] = beat_head_r == beat_slot_t'(e);
      if (beat_head_onehot[e]) o_opnd |= beat_r[e];
    end
  end

  assign beat_head_valid = (beat_valid_r & beat_head_onehot) != '0;
  assign o_opnd_valid = i_rst_n && beat_head_valid;
  assign beat_take = o_opnd_valid && i_opnd_ready;

  // Pop the head beat when it is taken, a hole or killed
  // A killed beat can still be taken in the broadcast cycle, and the MAU drops it.
  logic beat_hole;
  logic beat_pop;
  beat_slot_t beat_last_slot;

  assign beat_hole = beat_count_r != '0 && !beat_head_valid;
  assign beat_pop = beat_take || beat_hole || (beat_kill & beat_head_onehot) != '0;
  assign beat_last_slot = beat_slot_add(beat_head_r, beat_count_r - beat_count_t'(1));

  // Roll the beat count back over killed beats at the young end
  beat_mask_t beat_kill_rest;
  logic beat_kill_suffix;
  beat_count_t beat_kill_count;
  beat_count_t beat_count_cut;

  always_comb begin
    beat_kill_rest   = beat_kill & ~beat_head_onehot;
    beat_kill_suffix = 1'b1;
    beat_kill_count  = '0;
    for (int e = 0; e < BEAT_DEPTH; e++) begin
      if (beat_kill_rest[e] && beat_slot_t'(e) != beat_last_slot
          && !beat_kill_rest[(e+1)%BEAT_DEPTH]) begin
        beat_kill_suffix = 1'b0;
      end
      beat_kill_count += beat_count_t'(beat_kill_rest[e]);
    end
  end

  assign beat_count_cut = beat_kill_suffix ? beat_count_r - beat_kill_count : beat_count_r;

  // Write the returned data behind the last beat
  // Data of a dropped read is written as a hole.
  logic beat_write;
  beat_slot_t write_slot;
  beat_mask_t write_onehot;

  assign beat_write = flight_valid_r && !flight_kill;
  assign write_slot = beat_slot_add(beat_head_r, beat_count_cut);

  always_comb begin
    for (int e = 0; e < BEAT_DEPTH; e++) begin
      write_onehot[e] = beat_write && write_slot == beat_slot_t'(e);
    end
  end

  for (genvar e = 0; e < BEAT_DEPTH; e++) begin : g_beat
    logic gclk;
    avc_mau_pkg::mau_operand_t beat_slot_r;

    avc_clock_gate #(
        .FLOPS(BEAT_BITS)
    ) u_gate (
        .i_clk    (i_clk),
        .i_enable (write_onehot[e]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    always_ff @(posedge gclk) begin
      beat_slot_r.tag  <= flight_tag_r;
      beat_slot_r.data <= i_rf_read_data;
    end

    assign beat_r[e] = beat_slot_r;
  end

  // Update the beat ring and the read in flight
  // A read of a job killed or dropped in this cycle is made but leaves nothing in flight.
  logic beat_gclk;
  beat_mask_t beat_popped;
  logic write_live;

  assign beat_popped = beat_head_onehot & {BEAT_DEPTH{beat_pop}};
  assign write_live = flight_live_r && !i_entry_free[flight_tag_r] && !flight_drop;

  avc_clock_gate #(
      .FLOPS(BEAT_CTRL_BITS)
  ) u_beat_gate (
      .i_clk    (i_clk),
      .i_enable (!i_rst_n || read || flight_valid_r || beat_count_r != '0),
      .i_test_en(i_test_en),
      .o_gclk   (beat_gclk)
  );

  always_ff @(posedge beat_gclk) begin
    if (!i_rst_n) begin
      beat_head_r <= '0;
      beat_count_r <= '0;
      beat_valid_r <= '0;
      beat_live_r <= '0;
      flight_valid_r <= 1'b0;
      flight_live_r <= 1'b0;
      flight_tag_r <= '0;
    end else begin
      beat_head_r <= beat_pop ? beat_slot_add(beat_head_r, beat_count_t'(1)) : beat_head_r;
      beat_count_r <= beat_count_cut - beat_count_t'(beat_pop) + beat_count_t'(beat_write);
      beat_valid_r <= (beat_valid_r & ~beat_kill & ~beat_drop & ~beat_popped)
          | (write_onehot & {BEAT_DEPTH{!flight_drop}});
      beat_live_r <= (beat_live_r & ~beat_free & ~beat_kill & ~beat_drop & ~beat_popped)
          | (write_onehot & {BEAT_DEPTH{write_live}});
      flight_valid_r <= read && !head_kill && !head_drop;
      flight_live_r <= head_live && !head_free;
      flight_tag_r <= head_job.tag;
    end
  end

  // Flag a job that finds the ring full
  always_comb begin
    o_error = '0;
    o_error[IERR_JOB_OVERFLOW] = i_alloc_job_valid && job_full;
  end

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  int unsigned total_flops;
  int unsigned enabled_flops;
  int unsigned job_total[JOB_DEPTH];
  int unsigned job_enabled[JOB_DEPTH];
  int unsigned beat_total[BEAT_DEPTH];
  int unsigned beat_enabled[BEAT_DEPTH];

  for (genvar j = 0; j < JOB_DEPTH; j++) begin : g_job_count
    assign job_total[j]   = g_job[j].u_gate.total_flops;
    assign job_enabled[j] = g_job[j].u_gate.enabled_flops;
  end

  for (genvar e = 0; e < BEAT_DEPTH; e++) begin : g_beat_count
    assign beat_total[e]   = g_beat[e].u_gate.total_flops;
    assign beat_enabled[e] = g_beat[e].u_gate.enabled_flops;
  end

  always_comb begin
    total_flops   = u_job_gate.total_flops + u_beat_gate.total_flops;
    enabled_flops = u_job_gate.enabled_flops + u_beat_gate.enabled_flops;
    for (int j = 0; j < JOB_DEPTH; j++) begin
      total_flops += job_total[j];
      enabled_flops += job_enabled[j];
    end
    for (int e = 0; e < BEAT_DEPTH; e++) begin
      total_flops += beat_total[e];
      enabled_flops += beat_enabled[e];
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
  // Follow each job by tag and push count, apart from the live bits above
  localparam int GEN_W = 8;

  job_slot_t push_slot;

  assign push_slot = job_tail_cut[JOB_PTR_W-1:0];

  typedef logic [GEN_W-1:0] gen_t;

  gen_t tag_gen_r[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] tag_live_r;
  logic [NUM_ENTRIES-1:0] tag_dead_r;
  gen_t dead_gen_r[NUM_ENTRIES];
  gen_t job_gen_r[JOB_DEPTH];
  gen_t flight_gen_r;
  gen_t beat_gen_r[BEAT_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_live_r <= '0;
      tag_dead_r <= '0;
      for (int t = 0; t < NUM_ENTRIES; t++) tag_gen_r[t] <= '0;
    end else begin
      for (int t = 0; t < NUM_ENTRIES; t++) begin
        if (tag_live_r[t] && i_entry_cut[t]) begin
          tag_live_r[t] <= 1'b0;
          if (!i_entry_free[t]) begin
            tag_dead_r[t] <= 1'b1;
            dead_gen_r[t] <= tag_gen_r[t];
          end
        end
        if (push && i_alloc_job.tag == vcu_tag_t'(t)) begin
          tag_live_r[t] <= 1'b1;
          tag_gen_r[t]  <= tag_gen_r[t] + gen_t'(1);
        end
      end
    end
    for (int j = 0; j < JOB_DEPTH; j++) begin
      if (close_move[j]) job_gen_r[j] <= job_gen_r[(j+JOB_DEPTH-1)%JOB_DEPTH];
    end
    if (push) job_gen_r[push_slot] <= tag_gen_r[i_alloc_job.tag] + gen_t'(1);
    if (read) flight_gen_r <= job_gen_r[job_head_slot];
    if (beat_write) beat_gen_r[write_slot] <= flight_gen_r;
  end

  logic read_killed;
  logic beat_killed;
  logic data_killed;

  assign read_killed = tag_dead_r[head_job.tag]
      && dead_gen_r[head_job.tag] == job_gen_r[job_head_slot];
  assign beat_killed = tag_dead_r[o_opnd.tag]
      && dead_gen_r[o_opnd.tag] == beat_gen_r[beat_head_r];
  assign data_killed = tag_dead_r[flight_tag_r] && dead_gen_r[flight_tag_r] == flight_gen_r;

  // Find a valid job among the slots that a trim takes back
  logic trim_over_valid;

  always_comb begin
    trim_over_valid = 1'b0;
    for (int k = 0; k < JOB_DEPTH; k++) begin
      job_slot_t slot;
      slot = job_tail_cut[JOB_PTR_W-1:0] + job_slot_t'(k);
      if (job_ptr_t'(k) < job_tail_r - job_tail_cut && job_valid_r[slot]) trim_over_valid = 1'b1;
    end
  end

  // Find the place being closed
  job_mask_t hole_place;
  job_mask_t close_place;

  assign hole_place = free_above != '0 ? free_above & ~free_above_under
      : free_below & ~free_below_under;
  assign close_place = hole_middle ? hole_place : drop_cand;

  // Find the job slots inside the ring and a valid job younger than the place being closed
  job_mask_t job_inside;
  logic valid_behind_place;

  always_comb begin
    job_slot_t place_offset;
    place_offset = '0;
    valid_behind_place = 1'b0;
    for (int j = 0; j < JOB_DEPTH; j++) begin
      job_slot_t job_offset;
      job_offset = job_slot_t'(j) - job_head_slot;
      job_inside[j] = job_ptr_t'(job_offset) < job_count;
      if (close_place[j]) place_offset |= job_offset;
    end
    for (int j = 0; j < JOB_DEPTH; j++) begin
      if (job_inside[j] && job_valid_r[j] && job_slot_t'(j) - job_head_slot > place_offset)
        valid_behind_place = 1'b1;
    end
  end

  // Find the live tags and the beat slots inside the ring
  beat_mask_t beat_inside;
  logic [NUM_ENTRIES-1:0] live_tags;
  logic live_tag_twice;

  always_comb begin
    live_tags = '0;
    live_tag_twice = 1'b0;
    for (int j = 0; j < JOB_DEPTH; j++) begin
      if (job_valid_r[j] && job_live_r[j]) begin
        if (live_tags[job_r[j].tag]) live_tag_twice = 1'b1;
        live_tags[job_r[j].tag] = 1'b1;
      end
    end
    for (int e = 0; e < BEAT_DEPTH; e++) begin
      int beat_offset;
      beat_offset = e - int'(beat_head_r);
      if (beat_offset < 0) beat_offset += BEAT_DEPTH;
      beat_inside[e] = beat_offset < int'(beat_count_r);
    end
  end

  a_read_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rf_read_valid && !o_opnd_valid);

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_opnd_valid && !i_opnd_ready && (beat_kill & beat_head_onehot) == '0
      && (beat_drop & beat_head_onehot) == '0 |=> o_opnd_valid && $stable(
      o_opnd
  ));

  a_no_read_after_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rf_read_valid |-> !read_killed);

  a_no_beat_after_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_opnd_valid |-> !beat_killed);

  a_no_data_after_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_write |-> !data_killed);

  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_write |-> int'(beat_count_cut) < BEAT_DEPTH);

  a_beats_within_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(beat_head_r) < BEAT_DEPTH && int'(beat_count_r) + int'(flight_valid_r) <= BEAT_DEPTH);

  a_beat_slots_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (beat_valid_r & ~beat_inside) == '0 && (beat_live_r & ~beat_valid_r) == '0);

  a_jobs_within_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_count <= job_ptr_t'(JOB_DEPTH));

  a_job_slots_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (job_valid_r & ~job_inside) == '0
      && (job_live_r & ~job_valid_r) == '0);

  a_one_live_job_per_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !live_tag_twice);

  a_live_jobs_of_live_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (live_tags & ~tag_live_r) == '0);

  a_live_after_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid && head_live |-> (job_valid_r & ~job_live_r) == '0);

  a_job_owes_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_job_valid |-> i_alloc_job.masked || i_alloc_job.indexed);

  a_push_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> !job_valid_r[push_slot] || job_kill[push_slot] || head_vacate[push_slot]);

  a_push_not_moved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push_onehot & close_move) == '0);

  a_close_dropped_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close |-> $onehot(close_place) && (close_place & job_inside) != '0
      && (close_place & (~job_valid_r | job_drop)) != '0);

  a_close_hole_in_middle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close_hole |-> (close_place & head_onehot_r) == '0 && valid_behind_place);

  a_head_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_onehot_r == job_mask_t'(1) << job_head_slot && head_fill == fill_down(head_onehot_r));

  a_push_at_head_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_at_head == ((push_onehot & head_onehot_r) != '0));

  a_push_at_next_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_leave && !head_shift |-> push_at_next == ((push_onehot & next_onehot) != '0)
      || push_at_next && next_kill && (push_onehot & next_onehot) == '0);

  a_push_at_next2_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_leave && head_shift && close_next |-> push_at_next2 == ((push_onehot & next2_onehot) != '0));

  a_push_past_shifted_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_shift && !(head_leave && close_next)
      |-> (push_onehot & (head_leave ? next2_onehot : next_onehot)) == '0);

  a_head_job_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid |-> head_job_r == job_r[job_head_slot]);

  a_push_at_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> push_onehot == job_mask_t'(1) << push_slot);

  a_trim_over_holes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_trim |-> job_tail_cut - job_head_r != '0 && job_tail_cut - job_head_r < job_count
      && !trim_over_valid && trim_stop[job_tail_cut[JOB_PTR_W-1:0]-job_slot_t'(1)]);

  a_rollback_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_rollback |-> job_tail_cut - job_head_r != '0 && job_tail_cut - job_head_r < job_count);

  a_no_job_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc_job_valid && job_full));
`endif

endmodule
