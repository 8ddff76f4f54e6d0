// Address walk and lookup slot unit testbench

module tb_mau_walk;
  import avc_pkg::*;
  import avc_mau_pkg::*;

  `include "tb_mau_walk_model.svh"

  localparam int MAX_CYCLES = 200000;
  localparam int MAX_PRINTED = 20;
  localparam int TLB_MAX_WAIT = 64;

  // Test knobs
  string test_name;
  int num_instr = 40;
  int mode_weights[6] = '{4, 3, 3, 1, 1, 1};
  int mask_pct = 30;
  int misalign_pct = 5;
  int vstart_pct = 15;
  int seg_pct = 30;
  int fault_pct = 0;
  int kill_pct = 0;
  int stop_pct = 0;
  int tlb_ready_pct = 100;
  int tlb_latency = 4;
  int queue_stall_pct = 0;
  int pop_pct = 100;
  int operand_delay = 0;
  int start_delay = 0;
  int alloc_pct = 75;
  int max_evl_knob = VLEN;
  int reset_at = -1;
  bit bad_id = 0;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  logic test_en;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Records side
  mau_record_t rec[NUM_RECORDS];
  rec_state_t rec_state[NUM_RECORDS];
  logic [NUM_RECORDS-1:0] rec_kill_now;
  logic [NUM_RECORDS-1:0] rec_stop_now;
  logic walk_valid;
  rec_idx_t walk_rec;
  logic walk_next_valid;
  rec_idx_t walk_next_rec;
  logic walk_start;
  rec_idx_t walk_start_rec;
  logic walk_end;
  rec_idx_t walk_end_rec;

  // Operand side
  rec_idx_t opnd_rec;
  logic idx_req_valid;
  logic [ELEM_W-1:0] idx_req_elem;
  logic mask_valid;
  logic [VLEN-1:0] mask;
  logic idx_valid;
  vaddr_t idx_value;

  // Walk to translation
  logic piece_valid;
  piece_t piece;
  logic piece_ready;
  logic [NUM_RECORDS-1:0] rec_fault_known;
  logic [NUM_RECORDS-1:0] rec_busy;

  // Piece queue side
  logic queue_push;
  piece_t queue_piece;
  lookup_id_t queue_slot;
  logic queue_ready;
  slot_state_t slot[NUM_LOOKUPS];
  logic piece_pop;
  lookup_id_t pop_slot;
  logic pop_lookup;

  // TLB side
  logic tlb_req_valid;
  tlb_req_t tlb_req;
  logic tlb_req_ready;
  logic tlb_rsp_valid;
  tlb_rsp_t tlb_rsp;
  logic err_tlb_id;

  avc_mau_walk u_walk (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_test_en(test_en),
      .i_rec(rec),
      .i_rec_state(rec_state),
      .i_rec_kill_now(rec_kill_now),
      .i_rec_stop_now(rec_stop_now),
      .i_walk_valid(walk_valid),
      .i_walk_rec(walk_rec),
      .i_walk_next_valid(walk_next_valid),
      .i_walk_next_rec(walk_next_rec),
      .o_walk_start(walk_start),
      .o_walk_start_rec(walk_start_rec),
      .o_walk_end(walk_end),
      .o_walk_end_rec(walk_end_rec),
      .o_opnd_rec(opnd_rec),
      .o_idx_req_valid(idx_req_valid),
      .o_idx_req_elem(idx_req_elem),
      .i_mask_valid(mask_valid),
      .i_mask(mask),
      .i_idx_valid(idx_valid),
      .i_idx_value(idx_value),
      .o_piece_valid(piece_valid),
      .o_piece(piece),
      .i_piece_ready(piece_ready),
      .i_rec_fault_known(rec_fault_known)
  );

  avc_mau_xlate u_xlate (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_test_en(test_en),
      .i_walk_start(walk_start),
      .i_walk_start_rec(walk_start_rec),
      .i_piece_valid(piece_valid),
      .i_piece(piece),
      .o_piece_ready(piece_ready),
      .o_rec_fault_known(rec_fault_known),
      .o_rec_busy(rec_busy),
      .o_queue_push(queue_push),
      .o_queue_piece(queue_piece),
      .o_queue_slot(queue_slot),
      .i_queue_ready(queue_ready),
      .o_slot(slot),
      .i_piece_pop(piece_pop),
      .i_pop_slot(pop_slot),
      .i_pop_lookup(pop_lookup),
      .o_tlb_req_valid(tlb_req_valid),
      .o_tlb_req(tlb_req),
      .i_tlb_req_ready(tlb_req_ready),
      .i_tlb_rsp_valid(tlb_rsp_valid),
      .i_tlb_rsp(tlb_rsp),
      .o_err_tlb_id(err_tlb_id)
  );

  // Checker state
  int errors = 0;
  localparam int STREAM_GROUPS = 6;
  longint stream_first[STREAM_GROUPS];
  longint stream_last[STREAM_GROUPS];
  int stream_pieces[STREAM_GROUPS];
  int stream_group[walk_instr];
  walk_instr stimulus[$];
  int next_instr = 0;
  walk_expect expect_of[NUM_RECORDS];
  longint rec_seq[NUM_RECORDS];
  longint seq_count = 0;
  longint walk_start_cycle[NUM_RECORDS];
  bit requested_once[NUM_RECORDS];
  int first_request[STREAM_GROUPS];
  int instr_done = 0;
  int pieces_total = 0;
  int requests_total = 0;
  int responses_total = 0;
  int reuse_total = 0;
  int faults_total = 0;
  int misaligned_total = 0;
  int cuts_total = 0;
  int fault_ends_total = 0;
  int bad_ids_sent = 0;
  int bad_ids_seen = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_PRINTED) $error("cycle %0d: %s", cycle, msg);
    else if (errors == MAX_PRINTED + 1) $display("further mismatches are counted only");
  endfunction

  // Page map
  typedef struct {
    logic [PPN_W-1:0] ppn;
    bit fault;
    bit access;
  } page_t;
  page_t page_map[logic [VPN_W-1:0]];

  function automatic page_t page_of(logic [VPN_W-1:0] vpn);
    if (!page_map.exists(vpn)) begin
      page_t page;
      page.ppn = PPN_W'({$urandom, $urandom});
      page.fault = $urandom_range(99) < fault_pct;
      page.access = page.fault && $urandom_range(1);
      page_map[vpn] = page;
    end
    return page_map[vpn];
  endfunction

  // Slot model: owner and page of every lookup ID while the slot is held
  bit model_held[NUM_LOOKUPS];
  int model_rec[NUM_LOOKUPS];
  logic [VPN_W-1:0] model_vpn[NUM_LOOKUPS];
  bit model_requested[NUM_LOOKUPS];
  bit model_owed[NUM_LOOKUPS];
  bit model_done[NUM_LOOKUPS];
  int model_uses[NUM_LOOKUPS];
  longint model_owed_since[NUM_LOOKUPS];

  // Piece queue model
  piece_t queue_pieces[PIECE_DEPTH];
  lookup_id_t queue_slots[PIECE_DEPTH];
  int queue_head = 0;
  int queue_count = 0;
  logic queue_stall_r;
  logic pop_enable_r;

  // Every value that reaches the DUT is copied with a nonblocking assignment,
  // so that the gated flops of the DUT see the values from before the edge.
  int queue_count_q;
  piece_t queue_head_q;
  lookup_id_t queue_head_slot_q;

  assign queue_ready = (queue_count_q < PIECE_DEPTH) && !queue_stall_r;

  always_comb begin
    piece_pop  = 1'b0;
    pop_slot   = queue_head_slot_q;
    pop_lookup = queue_head_q.lookup;
    if (queue_count_q > 0 && pop_enable_r) begin
      piece_pop = !queue_head_q.lookup || slot[queue_head_slot_q].done
          || rec_state[queue_head_q.rec].dead;
    end
  end

  // Operand model
  longint mask_ready_at[NUM_RECORDS];
  longint index_ready_at[NUM_RECORDS];
  logic [VLEN-1:0] op_mask[NUM_RECORDS];
  logic op_masked[NUM_RECORDS];
  int op_evl[NUM_RECORDS];
  vaddr_t op_index[NUM_RECORDS][VLEN];

  always_comb begin
    mask_valid = 1'b0;
    mask = '0;
    idx_valid = 1'b0;
    idx_value = '0;
    if (rec_state[opnd_rec].valid) begin
      mask_valid = op_masked[opnd_rec] && cycle >= mask_ready_at[opnd_rec];
      mask = op_mask[opnd_rec];
      if (idx_req_valid && int'(idx_req_elem) < op_evl[opnd_rec]) begin
        idx_valid = cycle >= index_ready_at[opnd_rec] + longint'(idx_req_elem) * operand_delay;
        idx_value = op_index[opnd_rec][idx_req_elem];
      end
    end
  end

  // Walk order: the oldest record whose walk has not ended, and the one after it
  // Each is valid once its record is ready to start, as a start offset can delay it.
  longint ready_at[NUM_RECORDS];

  always_comb begin
    int order[$];
    order.delete();
    walk_valid = 1'b0;
    walk_rec = '0;
    walk_next_valid = 1'b0;
    walk_next_rec = '0;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (rec_state[r].valid && !rec_state[r].walk_done) order.push_back(r);
    end
    order.sort() with (rec_seq[item]);
    if (order.size() > 0) begin
      walk_rec   = rec_idx_t'(order[0]);
      walk_valid = cycle >= ready_at[order[0]];
    end
    if (order.size() > 1) begin
      walk_next_rec   = rec_idx_t'(order[1]);
      walk_next_valid = cycle >= ready_at[order[1]];
    end
  end


  // TLB model
  longint tlb_pending_at[NUM_LOOKUPS];
  bit tlb_pending[NUM_LOOKUPS];
  logic [VPN_W-1:0] tlb_pending_vpn[NUM_LOOKUPS];

  // Generate the instructions of the test
  function automatic walk_instr make_instr();
    walk_instr in;
    int pick;
    int total;
    int max_evl;
    in = new();
    total = 0;
    foreach (mode_weights[m]) total += mode_weights[m];
    pick = $urandom_range(total - 1);
    in.mode = MEM_UNIT;
    foreach (mode_weights[m]) begin
      if (pick < mode_weights[m]) begin
        in.mode = m == 0 ? MEM_UNIT : m == 1 ? MEM_STRIDED : m == 2 ? MEM_INDEXED
            : m == 3 ? MEM_FOF : m == 4 ? MEM_WHOLE : MEM_MASK;
        break;
      end
      pick -= mode_weights[m];
    end
    in.store = $urandom_range(1);
    in.eew = eew_e'($urandom_range(3));
    in.idx_eew = eew_e'($urandom_range(3));
    in.nf = ($urandom_range(99) < seg_pct) ? $urandom_range(8, 2) : 1;
    if (in.mode == MEM_WHOLE || in.mode == MEM_MASK) in.nf = 1;
    if (in.mode == MEM_MASK) in.eew = EEW_8;
    in.eew_bytes = 1 << int'(in.eew);
    max_evl = VLEN / (in.nf * in.eew_bytes);
    if (max_evl < 1) begin
      in.nf   = 1;
      max_evl = VLEN / in.eew_bytes;
    end
    case (in.mode)
      MEM_WHOLE: in.evl = (1 << $urandom_range(3)) * (VLEN / 8) / in.eew_bytes;
      MEM_MASK:  in.evl = $urandom_range(VLEN / 8, 1);
      default:   in.evl = $urandom_range(max_evl < max_evl_knob ? max_evl : max_evl_knob, 1);
    endcase
    in.vstart = 0;
    if ($urandom_range(99) < vstart_pct) in.vstart = $urandom_range(in.evl + 1);
    in.masked = (in.mode != MEM_WHOLE && in.mode != MEM_MASK) && $urandom_range(99) < mask_pct;
    for (int i = 0; i < VLEN; i++) in.mask[i] = $urandom_range(3) != 0;
    in.base = 64'h0000_0040_0000_0000 + longint'($urandom_range(16 * 4096 - 1));
    in.base = in.base & ~longint'(in.eew_bytes - 1);
    if ($urandom_range(99) < misalign_pct && in.eew_bytes > 1) in.base += 1;
    case ($urandom_range(
        4
    ))
      0: in.stride = 0;
      1: in.stride = longint'(in.eew_bytes) * $urandom_range(16, 1);
      2: in.stride = -longint'(in.eew_bytes) * $urandom_range(16, 1);
      3: in.stride = longint'(in.nf * in.eew_bytes) * $urandom_range(3, 1);
      default:
      in.stride = ($urandom_range(1) ? 1 : -1) *
          (4096 + longint'(in.eew_bytes) * $urandom_range(8));
    endcase
    if ($urandom_range(99) < misalign_pct) in.stride += 1;
    for (int i = 0; i < VLEN; i++) begin
      longint unsigned value;
      value = longint'($urandom_range(16 * 4096 - 1)) & ~longint'(in.eew_bytes - 1);
      if ($urandom_range(199) < misalign_pct && in.eew_bytes > 1) value += 1;
      if (in.idx_eew == EEW_8) value &= 64'hFF;
      if (in.idx_eew == EEW_16) value &= 64'hFFFF;
      in.index[i] = value;
    end
    return in;
  endfunction

  // Remember the push times of each stream group
  function automatic void record_stream(walk_instr instr);
    int group;
    if (!stream_group.exists(instr)) return;
    group = stream_group[instr];
    if (stream_pieces[group] == 0) stream_first[group] = cycle;
    stream_last[group] = cycle;
    stream_pieces[group]++;
  endfunction

  // Count the pieces of a queue entry that leave
  task automatic pop_model(piece_t head, lookup_id_t id);
    if (head.lookup) begin
      if (!model_held[id] || model_uses[id] == 0)
        fail($sformatf("pop of slot %0d that is not used", id));
      else model_uses[id]--;
    end
  endtask

  // Free the model slots that are answered and unused
  task automatic free_model_slots();
    for (int s = 0; s < NUM_LOOKUPS; s++) begin
      if (model_held[s] && model_done[s] && model_uses[s] == 0) model_held[s] = 0;
    end
  endtask

  // Clear every model at reset
  task automatic clear_models();
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (rec_state[r].valid && expect_of[r] != null) cuts_total++;
      rec_state[r] <= '0;
      expect_of[r] = null;
    end
    for (int s = 0; s < NUM_LOOKUPS; s++) begin
      model_held[s] = 0;
      model_owed[s] = 0;
      model_done[s] = 0;
      model_requested[s] = 0;
      model_uses[s] = 0;
      tlb_pending[s] = 0;
    end
    queue_count = 0;
    queue_head  = 0;
    queue_count_q <= 0;
  endtask

  // Step the models once a cycle
  logic bad_rsp_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_models();
      bad_rsp_r <= 1'b0;
      rec_kill_now <= '0;
      rec_stop_now <= '0;
      tlb_rsp_valid <= 1'b0;
    end else begin
      step_models();
    end
  end

  task automatic step_models();
    int free_rec;

    // Check the error pulse one cycle after each response with an unknown ID
    if (err_tlb_id !== bad_rsp_r)
      fail($sformatf("o_err_tlb_id=%b, expected %b", err_tlb_id, bad_rsp_r));
    bad_rsp_r <= tlb_rsp_valid && !model_owed[tlb_rsp.id];

    // Check the slot outputs against the answers
    for (int s = 0; s < NUM_LOOKUPS; s++) begin
      if (model_held[s] && model_done[s]) begin
        page_t page;
        page = page_of(model_vpn[s]);
        if (!slot[s].done || slot[s].ppn != page.ppn || slot[s].fault != page.fault
            || slot[s].access != page.access)
          fail($sformatf("slot %0d state does not hold the answer of page %h", s, model_vpn[s]));
      end
    end

    // Kill and stop notices of this cycle
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (rec_kill_now[r] || rec_stop_now[r]) begin
        if (rec_kill_now[r]) rec_state[r].dead <= 1'b1;
        if (rec_stop_now[r]) rec_state[r].stop_valid <= 1'b1;
        if (expect_of[r] != null && !expect_of[r].ended) expect_of[r].cut = 1;
      end
    end

    // Piece pushed by translation
    if (queue_push) begin
      walk_expect ex;
      string msg;
      logic [VPN_W-1:0] vpn;
      ex = expect_of[queue_piece.rec];
      pieces_total++;
      vpn = queue_piece.block[BLOCK_ADDR_W-1-:VPN_W];
      if (ex == null || !rec_state[queue_piece.rec].valid) begin
        fail($sformatf("piece for record %0d that is not walking", queue_piece.rec));
      end else begin
        if (rec_state[queue_piece.rec].dead || rec_state[queue_piece.rec].stop_valid
            || rec_kill_now[queue_piece.rec] || rec_stop_now[queue_piece.rec])
          fail($sformatf("piece for record %0d after its kill or stop", queue_piece.rec));
        msg = ex.check_piece(queue_piece, cycle);
        record_stream(ex.instr);
        if (msg != "")
          fail($sformatf("record %0d piece: %s (%s)", queue_piece.rec, msg, ex.instr.describe()));
        if (queue_piece.misaligned) misaligned_total++;
      end
      if (queue_piece.lookup) begin
        int s;
        s = int'(queue_slot);
        if (model_held[s]) begin
          if (model_rec[s] != int'(queue_piece.rec) || model_vpn[s] != vpn)
            fail($sformatf("piece joins slot %0d of another page or record", s));
          reuse_total++;
        end else begin
          for (int o = 0; o < NUM_LOOKUPS; o++) begin
            if (model_held[o] && model_rec[o] == int'(queue_piece.rec) && model_vpn[o] == vpn)
              fail($sformatf("new slot %0d while slot %0d holds the same page", s, o));
          end
          model_held[s] = 1;
          model_rec[s] = int'(queue_piece.rec);
          model_vpn[s] = vpn;
          model_requested[s] = 0;
          model_owed[s] = 0;
          model_done[s] = 0;
          model_uses[s] = 0;
        end
        model_uses[s]++;
      end
      if (queue_count >= PIECE_DEPTH) fail("push into a full piece queue");
      queue_pieces[(queue_head+queue_count)%PIECE_DEPTH] = queue_piece;
      queue_slots[(queue_head+queue_count)%PIECE_DEPTH]  = queue_slot;
      queue_count++;
    end

    // Piece popped by the queue
    if (piece_pop) begin
      pop_model(queue_pieces[queue_head], queue_slots[queue_head]);
      queue_head = (queue_head + 1) % PIECE_DEPTH;
      queue_count--;
    end

    // TLB response
    if (tlb_rsp_valid) begin
      int s;
      s = int'(tlb_rsp.id);
      if (!model_owed[s]) begin
        bad_ids_seen++;
      end else begin
        page_t page;
        page = page_of(tlb_pending_vpn[s]);
        responses_total++;
        model_owed[s] = 0;
        model_done[s] = 1;
        if (page.fault) begin
          faults_total++;
          if (expect_of[model_rec[s]] != null && expect_of[model_rec[s]].fault_known_cycle < 0)
            expect_of[model_rec[s]].fault_known_cycle = cycle;
        end
      end
    end
    // TLB request
    if (tlb_req_valid && tlb_req_ready) begin
      int s;
      s = int'(tlb_req.id);
      requests_total++;
      if (!model_held[s] || model_requested[s])
        fail($sformatf("request for slot %0d that owes none", s));
      else if (model_vpn[s] != tlb_req.vpn)
        fail($sformatf("request for slot %0d names another page", s));
      model_requested[s] = 1;
      model_owed[s] = 1;
      model_owed_since[s] = cycle;
      tlb_pending[s] = 1;
      tlb_pending_at[s] = cycle + longint'($urandom_range(tlb_latency, 1));
      tlb_pending_vpn[s] = tlb_req.vpn;
    end

    free_model_slots();

    // End of a walk
    if (walk_end) begin
      walk_expect ex;
      ex = expect_of[walk_end_rec];
      if (ex == null || rec_state[walk_end_rec].walk_done) begin
        fail($sformatf("walk end for record %0d that is not walking", walk_end_rec));
      end else begin
        string msg;
        if (rec_state[walk_end_rec].dead || rec_state[walk_end_rec].stop_valid
            || rec_kill_now[walk_end_rec] || rec_stop_now[walk_end_rec])
          ex.cut = 1;
        msg = ex.check_end();
        if (msg != "")
          fail($sformatf("record %0d end: %s (%s)", walk_end_rec, msg, ex.instr.describe()));
        if (ex.cut) cuts_total++;
        else if (!ex.saw_last && ex.pieces > 0) fault_ends_total++;
        instr_done++;
      end
      rec_state[walk_end_rec].walk_done <= 1'b1;
    end

    // Free records whose walk and slots are gone
    for (int r = 0; r < NUM_RECORDS; r++) begin
      bit queued;
      queued = 0;
      for (int q = 0; q < queue_count; q++) begin
        if (int'(queue_pieces[(queue_head+q)%PIECE_DEPTH].rec) == r) queued = 1;
      end
      if (rec_state[r].valid && rec_state[r].walk_done && !rec_busy[r] && !queued && !walk_end) begin
        rec_state[r] <= '0;
        expect_of[r] = null;
      end
    end

    // Allocate the next instruction
    free_rec = -1;
    for (int r = NUM_RECORDS - 1; r >= 0; r--) begin
      if (!rec_state[r].valid && expect_of[r] == null) free_rec = r;
    end
    if (free_rec >= 0 && next_instr < stimulus.size() && $urandom_range(99) < alloc_pct) begin
      walk_instr  in;
      rec_state_t st;
      in = stimulus[next_instr];
      next_instr++;
      rec[free_rec] <= in.record(vcu_tag_t'(next_instr));
      st = '0;
      st.valid = 1'b1;
      rec_state[free_rec] <= st;
      expect_of[free_rec] = new(in, free_rec);
      rec_seq[free_rec] <= seq_count++;
      ready_at[free_rec] <= cycle + 1 + longint'($urandom_range(start_delay));
      mask_ready_at[free_rec] <= cycle + 1 + longint'($urandom_range(operand_delay));
      index_ready_at[free_rec] <= cycle + 1 + longint'($urandom_range(operand_delay));
      op_mask[free_rec] <= in.mask;
      op_masked[free_rec] <= in.masked;
      op_evl[free_rec] <= in.evl;
      for (int i = 0; i < VLEN; i++) op_index[free_rec][i] <= in.index[i];
    end

    // Time the first request of each walk
    if (walk_start) begin
      walk_start_cycle[walk_start_rec] = cycle;
      requested_once[walk_start_rec]   = 0;
    end
    if (tlb_req_valid && model_held[tlb_req.id] && !requested_once[model_rec[tlb_req.id]]) begin
      int r;
      int position;
      r = model_rec[tlb_req.id];
      requested_once[r] = 1;
      if (expect_of[r] != null && stream_group.exists(expect_of[r].instr)) begin
        position = stream_group[expect_of[r].instr];
        if (first_request[position] < 0)
          first_request[position] = int'(cycle - walk_start_cycle[r]);
      end
    end

    // Pick kills and stops for the next cycle
    rec_kill_now <= '0;
    rec_stop_now <= '0;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (rec_state[r].valid && !rec_state[r].dead && !rec_kill_now[r] && !rec_state[r].walk_done) begin
        if ($urandom_range(999) < kill_pct) rec_kill_now[r] <= 1'b1;
        else if (!rec_state[r].stop_valid && $urandom_range(999) < stop_pct)
          rec_stop_now[r] <= 1'b1;
      end
    end

    // Pick the next response, one a cycle, in any order
    tlb_rsp_valid <= 1'b0;
    tlb_rsp <= '0;
    begin
      int candidates[$];
      for (int s = 0; s < NUM_LOOKUPS; s++) begin
        if (tlb_pending[s] && tlb_pending_at[s] <= cycle) candidates.push_back(s);
      end
      if (candidates.size() > 0) begin
        int s;
        page_t page;
        s = candidates[$urandom_range(candidates.size()-1)];
        page = page_of(tlb_pending_vpn[s]);
        tlb_pending[s] = 0;
        tlb_rsp_valid <= 1'b1;
        tlb_rsp.id <= lookup_id_t'(s);
        tlb_rsp.ppn <= page.ppn;
        tlb_rsp.fault <= page.fault;
        tlb_rsp.access <= page.access;
      end else if (bad_id && $urandom_range(99) < 5) begin
        for (int s = 0; s < NUM_LOOKUPS; s++) begin
          if (!model_owed[s] && !(tlb_req_valid && tlb_req_ready && int'(tlb_req.id) == s)) begin
            tlb_rsp_valid <= 1'b1;
            tlb_rsp.id <= lookup_id_t'(s);
            tlb_rsp.fault <= 1'b1;
            bad_ids_sent++;
            break;
          end
        end
      end
    end

    // Present the queue head of the next cycle
    queue_count_q <= queue_count;
    queue_head_q <= queue_pieces[queue_head];
    queue_head_slot_q <= queue_slots[queue_head];

    // Random handshakes for the next cycle
    tlb_req_ready <= $urandom_range(99) < tlb_ready_pct;
    queue_stall_r <= $urandom_range(99) < queue_stall_pct;
    pop_enable_r <= $urandom_range(99) < pop_pct;

    // Look for a lookup owed too long
    for (int s = 0; s < NUM_LOOKUPS; s++) begin
      if (model_owed[s] && cycle - model_owed_since[s] > TLB_MAX_WAIT + tlb_latency)
        fail($sformatf("slot %0d response never came", s));
    end
  endtask

  // Apply the knobs of a test
  task automatic set_test();
    case (test_name)
      "smoke": begin
        num_instr = 12;
        mask_pct = 0;
        misalign_pct = 0;
        vstart_pct = 0;
        seg_pct = 0;
      end
      "contiguous": mode_weights = '{4, 0, 0, 2, 2, 2};
      "strided": mode_weights = '{0, 1, 0, 0, 0, 0};
      "indexed": begin
        mode_weights  = '{0, 0, 1, 0, 0, 0};
        operand_delay = 2;
      end
      "segments": begin
        seg_pct = 90;
        mode_weights = '{2, 2, 2, 1, 0, 0};
      end
      "faults": begin
        fault_pct = 25;
        misalign_pct = 15;
        num_instr = 80;
      end
      "segment_faults": begin
        seg_pct = 90;
        fault_pct = 30;
        queue_stall_pct = 40;
        tlb_latency = 2;
        mode_weights = '{2, 2, 2, 1, 0, 0};
        num_instr = 80;
      end
      "indexed_kill": begin
        mode_weights = '{0, 0, 1, 0, 0, 0};
        max_evl_knob = 6;
        kill_pct = 40;
        stop_pct = 10;
        queue_stall_pct = 50;
        num_instr = 150;
      end
      "kill_stop": begin
        kill_pct  = 15;
        stop_pct  = 15;
        fault_pct = 10;
        num_instr = 80;
      end
      "backpressure": begin
        tlb_ready_pct = 40;
        tlb_latency = 20;
        queue_stall_pct = 30;
        pop_pct = 40;
        operand_delay = 3;
        start_delay = 2;
        fault_pct = 10;
        num_instr = 60;
      end
      "reset_traffic": begin
        reset_at  = 300;
        fault_pct = 10;
        kill_pct  = 5;
        num_instr = 60;
      end
      "bad_id": begin
        bad_id = 1;
        num_instr = 30;
      end
      "random": begin
        fault_pct = 10;
        kill_pct = 4;
        stop_pct = 4;
        tlb_ready_pct = 80;
        tlb_latency = 8;
        queue_stall_pct = 10;
        pop_pct = 80;
        operand_delay = 1;
        start_delay = 1;
        num_instr = 150;
      end
      default: begin
        $error("unknown test %s", test_name);
        $finish;
      end
    endcase
  endtask

  // Measure streaming rates with hits and a ready queue
  task automatic run_stream();
    string names[STREAM_GROUPS] = '{
        "unit-stride",
        "whole-register",
        "mask",
        "strided",
        "indexed",
        "strided segment"
    };
    int counts[STREAM_GROUPS] = '{4, 2, 8, 4, 4, 4};
    tlb_latency = 1;
    alloc_pct   = 100;
    for (int group = 0; group < STREAM_GROUPS; group++) begin
      longint span;
      first_request[group] = -1;
      for (int n = 0; n < counts[group]; n++) begin
        walk_instr in;
        in = new();
        in.mode = group == 0 ? MEM_UNIT : group == 1 ? MEM_WHOLE : group == 2 ? MEM_MASK
            : group == 4 ? MEM_INDEXED : MEM_STRIDED;
        in.nf = group == 5 ? 3 : 1;
        in.eew = (group == 0 || group == 2) ? EEW_8 : group == 5 ? EEW_16 : EEW_32;
        in.eew_bytes = 1 << int'(in.eew);
        in.idx_eew = EEW_32;
        in.evl = group == 0 ? 256 : group == 1 ? 64 : group == 2 ? 32 : group == 5 ? 8 : 16;
        in.vstart = 0;
        in.masked = 0;
        in.base = 64'h0000_0040_0001_0000 + longint'(group * 4096 + n * 256);
        in.stride = group == 5 ? 12 : 8;
        for (int i = 0; i < VLEN; i++) in.index[i] = longint'(i * 12 % 1024 * 4);
        stimulus.push_back(in);
        stream_group[in] = group;
      end
      wait_idle();
      span = stream_last[group] - stream_first[group] + 1;
      $display("stream %s: %0d pieces of %0d instructions in %0d cycles from first to last push",
               names[group], stream_pieces[group], counts[group], span);
      if (span != longint'(stream_pieces[group]))
        fail($sformatf("%s does not stream one piece a cycle", names[group]));

      // The records unit needs a cycle after the intake, so the walk has two of the three cycles
      $display("stream %s: first TLB request %0d cycles after its walk started", names[group],
               first_request[group]);
      if (first_request[group] > 2 && (group != 4 || test_name == "first_request_indexed"))
        fail($sformatf("%s first TLB request later than 2 cycles", names[group]));
    end
  endtask

  // Wait for every instruction to finish and every slot to free
  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (next_instr >= stimulus.size() && !walk_valid && rec_busy == '0 && queue_count == 0
          && !tlb_req_valid)
        quiet++;
      else quiet = 0;
    end
  endtask

  // Test sequence
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    test_en = 1'b0;
    rst_n = 1'b0;
    tlb_req_ready = 1'b1;
    queue_stall_r = 1'b0;
    pop_enable_r = 1'b1;
    queue_count_q = 0;
    queue_head_q = '0;
    queue_head_slot_q = '0;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      rec[r] = '0;
      rec_state[r] = '0;
      expect_of[r] = null;
    end
    $display("test %s", test_name);
    if (test_name == "stream" || test_name == "first_request_indexed") begin
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      run_stream();
    end else begin
      set_test();
      for (int i = 0; i < num_instr; i++) stimulus.push_back(make_instr());
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      if (reset_at >= 0) begin
        repeat (reset_at) @(posedge clk);
        $display("reset under traffic at cycle %0d", cycle);
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
      end
      if (bad_id) $assertoff(0, tb_mau_walk.u_xlate.a_tlb_id_owed);
      wait_idle();
    end

    // Every slot must be free once the traffic has drained
    if (rec_busy != '0) fail("a lookup slot is still held after the traffic drained");
    if (bad_id && bad_ids_sent == 0) fail("the test sent no response with an unknown ID");
    $display(
        "walked %0d of %0d instructions, %0d cut by kill, stop or reset, %0d stopped at a fault",
        instr_done, stimulus.size(), cuts_total, fault_ends_total);
    $display(
        "%0d pieces, %0d lookups, %0d joined a held slot, %0d faulting answers, %0d misaligned",
        pieces_total, requests_total, reuse_total, faults_total, misaligned_total);
    if (bad_id)
      $display("%0d responses with an unknown ID sent, %0d seen", bad_ids_sent, bad_ids_seen);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED with %0d mismatches", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", MAX_CYCLES);
  end

endmodule
