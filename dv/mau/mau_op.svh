// Memory instruction

class mau_op;
  static int next_seq;
  int seq;

  // Instruction fields
  vcu_tag_t tag;
  bit store;
  mem_mode_e mode = MEM_UNIT;
  int nf = 1;
  eew_e eew = EEW_32;
  eew_e idx_eew = EEW_32;
  int evl = 8;
  int vstart;
  bit masked;
  logic [VA_W-1:0] base;
  logic [VA_W-1:0] stride;
  logic [VLEN-1:0] mask = '1;
  logic [VA_W-1:0] index[MAX_ELEMS];

  // Scalar tag when a real VCU dispatched it
  int stag = -1;

  // An arithmetic entry of the VCU that never reaches the MAU
  bit phantom;

  // Expected outcome from the reference model
  bit elem_fault[MAX_ELEMS];
  logic [CAUSE_W-1:0] elem_cause[MAX_ELEMS];
  logic [TVAL_W-1:0] elem_tval[MAX_ELEMS];
  int fault_elem;
  mau_piece_t pieces[$];
  int first_fault_piece;
  bit pages[logic [VPN_W-1:0]];

  // VCU side
  bit dispatched;
  int disp_cycle = -1;
  bit accepted;
  int intake_cycle = -1;
  bit resolved;
  bit answered;
  int answer_cycle = -1;
  bit killed;
  int kill_cycle = NEVER;
  bit stopped;
  int stop_cycle = NEVER;
  int stop;
  answer_kind_e stop_kind;
  int release_limit;
  int release_before;
  int release_cycle = -1;
  bit retired;
  int retire_cycle = -1;
  bit abandoned;
  int present_cycle;
  int seed;
  int beats_left;
  int beats_taken;
  bit early_beats;
  int first_beat_cycle = -1;
  int first_beat_taken = -1;
  int beat_held;

  // Test controls of the VCU model
  bit hold_release;

  // Reports seen
  bit reported[MAX_ELEMS];
  bit cleared[MAX_ELEMS];
  int report_cycle[MAX_ELEMS];
  int reports;
  int seen_fault = -1;
  logic [CAUSE_W-1:0] seen_cause;
  logic [TVAL_W-1:0] seen_tval;
  int frontier;

  // Accesses seen
  int next_piece;
  bit access_closed;
  int accesses;
  int first_access_cycle = -1;
  int last_access_cycle = -1;
  int rec = -1;

  // Beat buffers as the operand unit keeps them
  bit beats_closed;

  function new();
    seq = next_seq++;
    foreach (index[i]) index[i] = '0;
  endfunction

  // Same instruction, fetched again after a kill
  function mau_op copy();
    mau_op again = new();
    again.store = store;
    again.mode = mode;
    again.nf = nf;
    again.eew = eew;
    again.idx_eew = idx_eew;
    again.evl = evl;
    again.vstart = vstart;
    again.masked = masked;
    again.base = base;
    again.stride = stride;
    again.mask = mask;
    again.index = index;
    again.phantom = phantom;
    return again;
  endfunction

  function int eb();
    return eew_bytes(eew);
  endfunction

  function bit active(int i);
    return !masked || mask[i];
  endfunction

  function bit contiguous();
    return mode inside {MEM_UNIT, MEM_FOF, MEM_WHOLE, MEM_MASK};
  endfunction

  function bit has_elements();
    return vstart < evl;
  endfunction

  // Virtual address of field f of element i
  function logic [VA_W-1:0] addr(int i, int f);
    case (mode)
      MEM_STRIDED: return base + stride * VA_W'(i) + VA_W'(f * eb());
      MEM_INDEXED: return base + index[i] + VA_W'(f * eb());
      default: return base + VA_W'((i * nf + f) * eb());
    endcase
  endfunction

  // Index register groups that hold elements [vstart, evl)
  function int index_per_beat();
    return VLEN / (8 * eew_bytes(idx_eew));
  endfunction

  function int first_index_beat();
    return vstart / index_per_beat();
  endfunction

  function int last_index_beat();
    return (evl - 1) / index_per_beat();
  endfunction

  // Buffer of the next beat to be taken, and its index group
  function bit next_beat_mask();
    return masked && beats_taken == 0;
  endfunction

  function int next_index_group();
    return first_index_beat() + beats_taken - int'(masked);
  endfunction

  function logic [VLEN-1:0] index_beat(int group);
    logic [VLEN-1:0] data = '0;
    int per = index_per_beat();
    int width = 8 * eew_bytes(idx_eew);
    for (int k = 0; k < per; k++)
      for (int b = 0; b < width; b++) data[k*width+b] = index[group*per+k][b];
    return data;
  endfunction

  function mau_instr_t payload();
    mau_instr_t p;
    p.tag = tag;
    p.store = store;
    p.mem_mode = mode;
    p.nf_m1 = FIELD_W'(nf - 1);
    p.eew = eew;
    p.idx_eew = idx_eew;
    p.evl = VL_W'(evl);
    p.vstart = VSTART_W'(vstart);
    p.masked = masked;
    p.base = base;
    p.stride = stride;
    return p;
  endfunction

  function string name();
    return $sformatf("#%0d tag %0d %s %s nf %0d e%0d%s evl %0d vstart %0d%s base %h%s", seq, tag,
                     store ? "store" : "load", mode.name(), nf, 8 * eb(),
                     mode == MEM_INDEXED ? $sformatf(" idx e%0d", 8 * eew_bytes(idx_eew)) : "", evl, vstart,
                     masked ? " masked" : "", base,
                     mode == MEM_STRIDED ? $sformatf(" stride %0d", $signed(stride)) : "");
  endfunction

  // Lowest element that any byte of the mask belongs to, and the highest
  function int lowest_elem(mau_piece_t p, logic [BLOCK_BYTES-1:0] bytes);
    for (int b = 0; b < BLOCK_BYTES; b++) if (bytes[b]) return p.elem_of[b];
    return -1;
  endfunction

  function int highest_elem(mau_piece_t p, logic [BLOCK_BYTES-1:0] bytes);
    int top = -1;
    for (int b = 0; b < BLOCK_BYTES; b++) if (bytes[b]) top = max2(top, p.elem_of[b]);
    return top;
  endfunction

  function int first_field(mau_piece_t p, logic [BLOCK_BYTES-1:0] bytes);
    for (int b = 0; b < BLOCK_BYTES; b++) if (bytes[b]) return p.field_of[b];
    return -1;
  endfunction

  // Bytes of the piece that belong to elements below the stop
  function logic [BLOCK_BYTES-1:0] trim(mau_piece_t p, int limit);
    logic [BLOCK_BYTES-1:0] bytes = p.bytes;
    for (int b = 0; b < BLOCK_BYTES; b++) if (bytes[b] && p.elem_of[b] >= limit) bytes[b] = 1'b0;
    return bytes;
  endfunction

  // Bytes that piece k issues with in cycle c, zero when it is dropped
  function logic [BLOCK_BYTES-1:0] issue_bytes(int k, int c);
    if (k >= first_fault_piece || dead_at(c)) return '0;
    if (stopped && c >= stop_cycle) return trim(pieces[k], stop);
    return pieces[k].bytes;
  endfunction

  // Release limit seen by the MAU in cycle c
  function int release_at(int c);
    return c >= release_cycle ? release_limit : release_before;
  endfunction

  function bit dead_at(int c);
    return abandoned || (killed && c >= kill_cycle);
  endfunction

  // Accesses still owed in cycle c. A bench that does not model load data requires none of a
  // load after it retires.
  static bit load_ends_at_retire;

  function int accesses_left(int c);
    int left = 0;
    if (dead_at(c) || !accepted) return 0;
    for (int k = next_piece; k < first_fault_piece; k++) if (issue_bytes(k, c) != '0) left++;
    return left;
  endfunction

  function int accesses_owed(int c);
    if (load_ends_at_retire && !store && retired && c >= retire_cycle) return 0;
    return accesses_left(c);
  endfunction

  // Elements in [vstart, limit) not reported yet
  function string unreported(int limit);
    string s = "";
    int count = 0;
    for (int i = vstart; i < limit; i++)
      if (!reported[i]) begin
        if (count < 8) s = {s, $sformatf(" %0d", i)};
        count++;
      end
    if (count > 8) s = {s, $sformatf(" and %0d more", count - 8)};
    return s;
  endfunction

  // Stop element for the VCU: the lowest fault, or evl
  function int end_elem();
    if (stopped) return stop;
    return evl;
  endfunction
endclass
