// Register file, memory, load returns and store buffer of the joined bench

// Dispatched instruction
class sys_entry;
  avc_instr instr;
  sys_vinstr op;
  int tag;
  int stag;
  int stop;
  int stop_cycle = NEVER;
  bit dead;
  int kill_cycle = NEVER;
  bit retired;
  int retire_cycle = NEVER;

  // Steps taken and results written at the end
  bit taken[int];
  logic [63:0] sum;
  bit sum_first;
  logic [VLEN-1:0] result_bits = '0;
  logic [VLEN-1:0] result_mask = '0;

  // Register writes, checked at retirement
  int written_reg[$];
  logic [VLEN-1:0] written_data[$];
  logic [VLEN-1:0] written_mask[$];

  // Load data and store buffer data by field * 256 + element
  mau_op mop;
  logic [63:0] load_value[int];
  int load_count[int];
  int returns_owed;
  logic [63:0] store_value[int];

  function string name();
    return $sformatf("%s tag %0d stag %0d", op.name(), tag, stag);
  endfunction

  function bit live();
    return !dead && !retired;
  endfunction
endclass

typedef struct {
  sys_entry entry;
  int key;
  int offset;
  logic [7:0] value;
  int due;
} sys_return_t;

class sys_bench;
  sys_regfile regs;
  sys_memory mem;
  avc_scoreboard sb;
  sys_program prog;
  int cycle;

  sys_entry owner[NUM_ENTRIES];
  sys_entry live_entries[$];
  sys_entry entry_of_instr[avc_instr];
  sys_entry entry_of_mop[mau_op];
  sys_return_t returns[$];
  int return_latency = 20;
  int dispatches;

  // Issue block's register read port
  bit read_was_valid;
  logic [VLEN-1:0] read_data;
  int reads;

  // Figures
  int load_bytes;
  int store_bytes;
  int store_waits;
  int missing_store_data;
  int missing_load_data;

  function new(avc_scoreboard sb, sys_program prog);
    this.sb = sb;
    this.prog = prog;
    regs = new();
    mem = new();
  endfunction

  function sys_entry dispatched(avc_instr instr, vcu_tag_t tag);
    sys_entry e = new();
    e.instr = instr;
    e.op = prog.find(instr);
    e.tag = int'(tag);
    e.stag = int'(instr.stag);
    e.stop = instr.evl;
    dispatches++;
    owner[tag] = e;
    live_entries.push_back(e);
    entry_of_instr[instr] = e;
    return e;
  endfunction

  function void link(sys_entry e, mau_op op);
    e.mop = op;
    entry_of_mop[op] = e;
  endfunction

  function sys_entry find(int tag, int stag);
    foreach (live_entries[i])
      if (live_entries[i].tag == tag && live_entries[i].stag == stag && live_entries[i].live()) return live_entries[i];
    return null;
  endfunction

  // Apply the VCU's notices, the retire record first
  function void notices(avc_out_t out);
    sys_entry e;
    if (out.ret_valid === 1'b1) begin
      e = find(int'(out.ret.tag), int'(out.ret.stag));
      if (e != null) begin
        e.retired = 1'b1;
        e.retire_cycle = cycle;
      end
    end
    if (out.kill_valid === 1'b1)
      foreach (live_entries[i])
        if (out.kill_mask[live_entries[i].tag] && live_entries[i].live() && owner[live_entries[i].tag] == live_entries[i]) begin
          live_entries[i].dead = 1'b1;
          live_entries[i].kill_cycle = cycle;
        end
    if (out.ans_event_valid === 1'b1 && out.ans_event.kind inside {ANS_TRAP, ANS_TRIM}) begin
      e = find(int'(out.ans_event.tag), int'(out.ans_event.stag));
      if (e != null) begin
        e.stop = min2(e.stop, out.ans_event.kind == ANS_TRIM ? int'(out.ans_event.vl) : int'(out.ans_event.vstart));
        e.stop_cycle = cycle;
      end
    end
    if (out.irq_accept_valid === 1'b1 && !out.irq_accept.after && !out.irq_accept.idle) begin
      e = find(int'(out.irq_accept.tag), int'(out.irq_accept.stag));
      if (e != null) begin
        e.stop = min2(e.stop, int'(out.irq_accept.vstart));
        e.stop_cycle = cycle;
      end
    end
  endfunction

  function void reset();
    foreach (live_entries[i]) live_entries[i].dead = 1'b1;
    live_entries.delete();
    foreach (owner[t]) owner[t] = null;
    returns.delete();
    read_was_valid = 1'b0;
    regs.staged_reg.delete();
    regs.staged_data.delete();
    regs.staged_mask.delete();
  endfunction

  // Forget finished entries
  function void prune();
    for (int i = live_entries.size() - 1; i >= 0; i--) begin
      sys_entry e = live_entries[i];
      if ((e.dead || (e.retired && cycle > e.retire_cycle + 2)) && owner[e.tag] != e) live_entries.delete(i);
    end
  endfunction

  // Read data of the last cycle's read
  function logic [VLEN-1:0] read_port_data();
    if (!read_was_valid) return {8{$urandom()}};
    return read_data;
  endfunction

  function void read_port(logic valid, vreg_t r);
    read_was_valid = valid === 1'b1;
    if (read_was_valid) begin
      read_data = regs.regs[int'(r)];
      reads++;
    end
  endfunction

  // Match an access to its piece as the MAU scoreboard does
  function bit access_piece(mau_vcu_follower follower, mem_access_t a, int c, output mau_op op, output int k);
    op = null;
    foreach (follower.intake_order[i]) begin
      mau_op candidate = follower.intake_order[i];
      if (candidate.tag != a.tag || candidate.access_closed || candidate.accesses_left(c) == 0) continue;
      op = candidate;
      break;
    end
    if (op == null) return 1'b0;
    k = op.next_piece;
    while (k < op.first_fault_piece && op.issue_bytes(k, c) == '0) k++;
    return k < op.pieces.size();
  endfunction

  // Offset of a piece's byte in its element
  function int byte_offset(mau_op op, mau_piece_t p, int b, output int key);
    logic [VA_W-1:0] va = {p.vblock[BLOCK_ADDR_W-1:0], BLOCK_W'(b)};
    int elem = p.elem_of[b];
    int field = p.field_of[b];
    key = field * 256 + elem;
    if (elem < 0) return -1;
    return int'(va - op.addr(elem, field));
  endfunction

  // Hold a store access until the store FU has handed over its data
  function bit store_ready(mau_vcu_follower follower, mau_out_t out, int c);
    mau_op op;
    mau_piece_t p;
    sys_entry e;
    int k;
    if (out.mem_valid !== 1'b1 || out.mem.store !== 1'b1) return 1'b1;
    if (!access_piece(follower, out.mem, c, op, k) || !entry_of_mop.exists(op)) return 1'b1;
    e = entry_of_mop[op];
    p = op.pieces[k];
    for (int b = 0; b < BLOCK_BYTES; b++) begin
      int key;
      if (!out.mem.bytes[b] || byte_offset(op, p, b, key) < 0) continue;
      if (!e.store_value.exists(key)) begin
        if (e.retired || e.dead) return 1'b1;
        store_waits++;
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Write store data, read load data
  function void mem_transfer(mau_in_t in, mau_out_t out, mau_op op);
    mau_piece_t p;
    sys_entry e;
    int k;
    if (in.rst_n !== 1'b1 || out.mem_valid !== 1'b1 || in.mem_ready !== 1'b1 || op == null) return;
    if (!entry_of_mop.exists(op)) return;
    e = entry_of_mop[op];
    k = op.next_piece - 1;
    if (k < 0 || k >= op.pieces.size()) return;
    p = op.pieces[k];
    for (int b = 0; b < BLOCK_BYTES; b++) begin
      int key;
      int offset;
      logic [PA_W-1:0] pa = out.mem.paddr + PA_W'(b);
      if (!out.mem.bytes[b]) continue;
      offset = byte_offset(op, p, b, key);
      if (offset < 0) continue;
      if (out.mem.store) begin
        logic [7:0] value = 8'hee;
        if (e.store_value.exists(key)) begin
          value = e.store_value[key][offset*8+:8];
        end else begin
          missing_store_data++;
          sb.fail($sformatf("store access of %s writes element %0d field %0d, which the store FU never handed over",
                            e.name(), key % 256, key / 256));
        end
        mem.write(pa, value);
        store_bytes++;
      end else begin
        sys_return_t r;
        r.entry = e;
        r.key = key;
        r.offset = offset;
        r.value = mem.read(pa);
        r.due = cycle + return_latency;
        returns.push_back(r);
        e.returns_owed++;
        load_bytes++;
      end
    end
  endfunction

  // Return load data, dropping it for killed instructions
  function void deliver();
    while (returns.size() > 0 && returns[0].due <= cycle) begin
      sys_return_t r = returns.pop_front();
      r.entry.returns_owed--;
      if (r.entry.dead) continue;
      if (!r.entry.load_value.exists(r.key)) begin
        r.entry.load_value[r.key] = '0;
        r.entry.load_count[r.key] = 0;
      end
      r.entry.load_value[r.key][r.offset*8+:8] = r.value;
      r.entry.load_count[r.key]++;
    end
  endfunction

  // Load element back
  function bit load_present(sys_entry e, int field, int elem);
    int key = field * 256 + elem;
    return e.load_count.exists(key) && e.load_count[key] >= e.op.elem_bytes();
  endfunction

  // No more load data to come
  function bit load_settled(sys_entry e);
    if (e.mop == null) return 1'b1;
    return e.returns_owed == 0 && e.mop.accesses_left(cycle) == 0 && e.mop.accepted;
  endfunction
endclass
