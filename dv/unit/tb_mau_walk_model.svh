// Address walk reference model

// One memory instruction as the intake hands it to a record
class walk_instr;
  mem_mode_e mode;
  bit store;
  int nf;
  int eew_bytes;
  eew_e eew;
  eew_e idx_eew;
  int evl;
  int vstart;
  bit masked;
  longint unsigned base;
  longint signed stride;
  logic [VLEN-1:0] mask;
  longint unsigned index[VLEN];

  // Segment bytes as walked, one field for whole-register and mask accesses
  function int seg_bytes();
    return nf * eew_bytes;
  endfunction

  function bit contiguous();
    return mode == MEM_UNIT || mode == MEM_FOF || mode == MEM_WHOLE || mode == MEM_MASK;
  endfunction

  function longint unsigned elem_addr(int elem);
    case (mode)
      MEM_STRIDED: return base + longint'(elem) * stride;
      MEM_INDEXED: return base + index[elem];
      default: return base + longint'(elem) * longint'(seg_bytes());
    endcase
  endfunction

  // Address of element vstart, field 0, or the base of an indexed access
  function longint unsigned start_addr();
    if (mode == MEM_INDEXED) return base;
    return elem_addr(vstart);
  endfunction

  function bit active(int elem);
    return !masked || mask[elem];
  endfunction

  function bit misaligned(int elem);
    return (elem_addr(elem) % longint'(eew_bytes)) != 0;
  endfunction

  function mau_record_t record(vcu_tag_t tag);
    mau_record_t rec;
    rec = '0;
    rec.tag = tag;
    rec.store = store;
    rec.mem_mode = mode;
    rec.nf_m1 = FIELD_W'(nf - 1);
    rec.eew = eew;
    rec.idx_eew = idx_eew;
    rec.evl = VL_W'(evl);
    rec.vstart = VSTART_W'(vstart);
    rec.masked = masked;
    rec.start = start_addr();
    rec.stride = stride;
    return rec;
  endfunction

  function string describe();
    return $sformatf(
        "mode %0d nf %0d eew %0d evl %0d vstart %0d masked %0b base %h stride %0d",
        mode,
        nf,
        eew_bytes,
        evl,
        vstart,
        masked,
        base,
        stride
    );
  endfunction
endclass

// Expected walk of one record, built from element addresses alone
class walk_expect;
  walk_instr instr;
  int rec;
  int next_elem;
  int last_piece_elem;
  bit ended;
  bit cut;
  bit saw_last;
  bit saw_misaligned;
  longint fault_known_cycle;
  int pieces;
  longint first_push_cycle;
  longint last_push_cycle;
  int bytes_seen[longint unsigned];
  int bytes_owed[longint unsigned];
  int partial_elem;
  longint unsigned partial_next;

  function new(walk_instr in, int record_index);
    instr = in;
    rec = record_index;
    next_elem = in.vstart;
    last_piece_elem = in.vstart - 1;
    fault_known_cycle = -1;
    first_push_cycle = -1;
    partial_elem = -1;
  endfunction

  // Element that holds a contiguous byte
  function int byte_elem(longint unsigned addr);
    longint unsigned zero;
    zero = instr.base;
    return int'((addr - zero) / longint'(instr.seg_bytes()));
  endfunction

  // Add the active bytes of a completed element to the owed bytes
  function void owe_element(int elem);
    longint unsigned addr;
    if (!instr.active(elem) || instr.misaligned(elem)) return;
    addr = instr.elem_addr(elem);
    for (int b = 0; b < instr.seg_bytes(); b++) bytes_owed[addr+longint'(b)]++;
  endfunction

  // Check one piece at its push; return a message on a mismatch
  function string check_piece(piece_t piece, longint cycle);
    longint unsigned block_addr;
    longint unsigned first_addr;
    int first;
    int lowest;
    int owner;
    block_addr = {piece.block, 5'b0};
    first = -1;
    for (int k = BLOCK_BYTES - 1; k >= 0; k--) if (piece.bytes[k]) first = k;
    first_addr = block_addr + longint'(first);
    pieces++;
    if (first_push_cycle < 0) first_push_cycle = cycle;
    last_push_cycle = cycle;

    if (ended) return "piece after the walk ended";
    if (fault_known_cycle >= 0 && cycle > fault_known_cycle && !piece.chain)
      return "piece that starts an element after a known fault";
    if (piece.lookup != (piece.bytes != '0)) return "lookup does not match the bytes";

    // Misaligned piece
    if (piece.misaligned) begin
      int elem;
      elem = int'(piece.fault_elem);
      if (piece.bytes != '0 || piece.lookup) return "misaligned piece with bytes";
      if (!piece.completes || piece.elem_hi != piece.fault_elem || !piece.last)
        return "misaligned piece does not complete its element as the last piece";
      if (int'(piece.elem_lo) != next_elem)
        return $sformatf("misaligned piece starts at %0d, expected %0d", piece.elem_lo, next_elem);
      for (int e = next_elem; e < elem; e++) begin
        if (instr.active(e))
          return $sformatf("misaligned fault at %0d skips active element %0d", elem, e);
      end
      if (elem >= instr.evl || !instr.active(elem) || !instr.misaligned(elem))
        return $sformatf("element %0d is not an active misaligned element", elem);
      if (piece.fault_vaddr != instr.elem_addr(elem))
        return "misaligned tval is not the element address";
      for (int e = next_elem; e < elem; e++) owe_element(e);
      next_elem = elem + 1;
      saw_misaligned = 1;
      saw_last = 1;
      return "";
    end

    // Bytes and their elements
    lowest = -1;
    for (int k = 0; k < BLOCK_BYTES; k++) begin
      if (!piece.bytes[k]) continue;
      bytes_seen[block_addr+longint'(k)]++;
    end
    if (instr.contiguous()) begin
      if (first >= 0) begin
        lowest = byte_elem(first_addr);
        if (lowest < instr.vstart || lowest >= instr.evl) return "byte outside the access";
        if (!instr.active(lowest)) return "byte of a masked-off element";
        if (instr.misaligned(lowest)) return "access for a misaligned element";
        if (int'(piece.fault_elem) != lowest)
          return $sformatf("fault element %0d, expected %0d", piece.fault_elem, lowest);
        if (piece.fault_vaddr != first_addr) return "fault address is not the first active byte";
        if (int'(piece.field) != int'((first_addr - instr.elem_addr(
                lowest
            )) / longint'(instr.eew_bytes)))
          return $sformatf("field %0d is not the field of the first active byte", piece.field);
        for (int k = 0; k < BLOCK_BYTES; k++) begin
          if (piece.bytes[k] && !instr.active(byte_elem(block_addr + longint'(k))))
            return "byte of a masked-off element";
        end
      end
      owner = -1;
      if (piece.completes) begin
        for (int e = int'(piece.elem_lo); e <= int'(piece.elem_hi); e++) begin
          longint unsigned last_byte;
          last_byte = instr.elem_addr(e) + longint'(instr.seg_bytes() - 1);
          if ((last_byte >> 5) != piece.block)
            return $sformatf(
                "element %0d completes in block %h, not its last byte's block", e, piece.block
            );
        end
        if (piece.chain != ((instr.elem_addr(int'(piece.elem_lo)) >> 5) != piece.block))
          return "chain does not say whether the first element began earlier";
      end
    end else begin
      int elem;
      longint unsigned addr;
      elem = int'(piece.fault_elem);
      addr = instr.elem_addr(elem);
      if (piece.elem_lo != piece.fault_elem || piece.elem_hi != piece.fault_elem)
        return "strided or indexed piece names more than one element";
      if (elem != next_elem)
        return $sformatf("piece of element %0d, expected %0d", elem, next_elem);
      if (!instr.active(elem)) begin
        if (piece.bytes != '0 || !piece.completes || piece.chain) return "masked-off element piece";
      end else begin
        longint unsigned piece_start;
        if (instr.misaligned(elem)) return "access for a misaligned element";
        piece_start = (partial_elem == elem) ? partial_next : addr;
        if (first_addr != piece_start)
          return $sformatf("piece starts at %h, expected %h", first_addr, piece_start);
        if (piece.fault_vaddr != piece_start) return "fault address is not the piece start";
        if (piece.chain != (piece_start != addr)) return "chain does not match the segment offset";
        if (int'(piece.field) != int'((piece_start - addr) / longint'(instr.eew_bytes)))
          return "field is not the field of the piece start";
        for (int k = 0; k < BLOCK_BYTES; k++) begin
          longint unsigned a;
          a = block_addr + longint'(k);
          if (piece.bytes[k] != (a >= piece_start && a < addr + longint'(instr.seg_bytes())))
            return $sformatf("byte %0d of block %h is wrong for element %0d", k, piece.block, elem);
        end
        if (piece.completes != ((addr + longint'(instr.seg_bytes()) - 1) >> 5 == piece.block))
          return "completes does not match the segment end";
        partial_elem = piece.completes ? -1 : elem;
        partial_next = block_addr + 32;
      end
    end

    // Completed elements
    if (piece.completes) begin
      if (int'(piece.elem_lo) != next_elem)
        return $sformatf(
            "completes %0d..%0d, expected from %0d", piece.elem_lo, piece.elem_hi, next_elem
        );
      if (piece.elem_hi < piece.elem_lo || int'(piece.elem_hi) >= instr.evl)
        return "bad element range";
      for (int e = int'(piece.elem_lo); e <= int'(piece.elem_hi); e++) owe_element(e);
      next_elem = int'(piece.elem_hi) + 1;
    end
    if (piece.last != (piece.completes && int'(piece.elem_hi) == instr.evl - 1))
      return "last flag does not match the final element";
    if (piece.last) saw_last = 1;
    return "";
  endfunction

  // Check the walk at its end; cut is set when a kill or stop ended it
  function string check_end();
    ended = 1;
    if (cut) begin
      foreach (bytes_seen[a]) begin
        if (!bytes_owed.exists(a) && instr.contiguous() && next_elem <= instr.evl) begin
          int elem;
          elem = byte_elem(a);
          if (elem < instr.vstart || elem >= instr.evl || !instr.active(elem))
            return $sformatf("cut walk accessed byte %h outside its active elements", a);
        end
      end
      return "";
    end
    if (instr.vstart >= instr.evl) begin
      if (pieces != 0) return "pieces for a record with no elements";
      return "";
    end
    if (!saw_last && fault_known_cycle < 0) return "walk ended without its last piece or a fault";
    if (saw_last && next_elem != instr.evl && !saw_misaligned) return "last piece before evl";
    if (partial_elem >= 0) return "walk ended inside a segment";
    foreach (bytes_seen[a]) begin
      if (!bytes_owed.exists(a) || bytes_owed[a] != bytes_seen[a]) begin
        // A byte of an element past the last completed one is a walk that left an element half done
        return $sformatf(
            "byte %h accessed %0d times, expected %0d",
            a,
            bytes_seen[a],
            bytes_owed.exists(
                a
            ) ? bytes_owed[a] : 0
        );
      end
    end
    foreach (bytes_owed[a]) begin
      if (!bytes_seen.exists(a))
        return $sformatf("byte %h of a completed element never accessed", a);
    end
    return "";
  endfunction
endclass
