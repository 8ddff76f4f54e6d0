// Expected reports and accesses of the piece queue

// Page map shared by every record
class mau_page_map;
  int fault_percent;
  bit [PPN_W-1:0] ppn[bit [VPN_W-1:0]];
  bit fault[bit [VPN_W-1:0]];
  bit access[bit [VPN_W-1:0]];

  function new(int percent);
    fault_percent = percent;
  endfunction

  function void clear();
    ppn.delete();
    fault.delete();
    access.delete();
  endfunction

  // Draw a page the first time it is used
  function void touch(bit [VPN_W-1:0] vpn);
    if (ppn.exists(vpn)) return;
    ppn[vpn] = {$urandom, $urandom};
    fault[vpn] = $urandom_range(99) < fault_percent;
    access[vpn] = $urandom_range(1);
  endfunction
endclass

// One piece as the walk hands it over, with the element of every byte
class mau_piece;
  piece_t piece;
  bit [VPN_W-1:0] vpn;
  int byte_elem[BLOCK_BYTES];
  int slot;
  longint push_cycle;
  bit faulting;
endclass

// One instruction record with its pieces and expected outcome
class mau_record_model;
  mau_record_t rec;
  int seq;
  int index;
  int seg_bytes;
  int elem_bytes;
  bit active[];
  longint unsigned addr[];
  bit misaligned[];
  mau_piece pieces[$];

  // Expected fault of each element, from its lowest faulting page
  bit elem_fault[];
  bit [CAUSE_W-1:0] elem_cause[];
  bit [TVAL_W-1:0] elem_tval[];
  int first_fault;
  int first_fault_piece;

  // Observed state
  bit reported[];
  bit cleared[];
  int pushed;
  int issue_next;
  bit killed;
  bit interrupted;
  bit trapped;
  bit restopped;
  bit retired;
  longint retire_cycle;
  longint stop_cycle;
  int stop;
  int release_limit;
  int reports;
  int accesses;

  function int evl();
    return int'(rec.evl);
  endfunction

  function int vstart();
    return int'(rec.vstart);
  endfunction

  function bit contiguous();
    return rec.mem_mode inside {MEM_UNIT, MEM_FOF, MEM_WHOLE, MEM_MASK};
  endfunction

  // Lowest element that has not cleared, capped at the first fault
  function int frontier();
    int e;
    e = vstart();
    while (e < evl() && cleared[e]) e++;
    return e;
  endfunction

  // Cut the element addresses into pieces as the walk would
  function void build(mau_page_map pages);
    int n;
    n = evl();
    misaligned = new[n];
    elem_fault = new[n];
    elem_cause = new[n];
    elem_tval = new[n];
    reported = new[n];
    cleared = new[n];
    first_fault = n;
    first_fault_piece = -1;
    for (int e = vstart(); e < n; e++) begin
      misaligned[e] = !contiguous() && (addr[e] % longint'(elem_bytes) != 0) && active[e];
    end
    if (contiguous()) build_contiguous();
    else build_separate();
    if (pieces.size() > 0) pieces[$].piece.last = 1'b1;

    // Find each element's fault
    for (int e = vstart(); e < n; e++) begin
      if (!active[e]) continue;
      if (misaligned[e]) begin
        elem_fault[e] = 1;
        elem_cause[e] = misaligned_cause(rec.store);
        elem_tval[e] = addr[e];
      end else begin
        for (longint unsigned a = addr[e]; a < addr[e] + longint'(seg_bytes); a++) begin
          bit [VPN_W-1:0] vpn;
          vpn = a[VA_W-1:PAGE_W];
          pages.touch(vpn);
          if (pages.fault[vpn]) begin
            elem_fault[e] = 1;
            elem_cause[e] = fault_cause(rec.store, pages.access[vpn]);
            elem_tval[e] = a;
            break;
          end
        end
      end
      if (elem_fault[e] && first_fault == n) first_fault = e;
    end

    // Find the first piece that faults
    foreach (pieces[p]) begin
      mau_piece mp;
      mp = pieces[p];
      if (mp.piece.lookup) begin
        pages.touch(mp.vpn);
        mp.faulting = pages.fault[mp.vpn];
      end
      mp.faulting = mp.faulting || mp.piece.misaligned;
      if (mp.faulting && first_fault_piece < 0) first_fault_piece = p;
    end
  endfunction

  // Fill the fields that every piece shares
  function mau_piece new_piece(longint unsigned start, longint unsigned stop_addr, int owner[],
                               int owner_first);
    mau_piece mp;
    int lowest_active;
    mp = new();
    mp.piece = '0;
    mp.piece.rec = rec_idx_t'(index);
    mp.piece.store = rec.store;
    mp.piece.block = start[VA_W-1:BLOCK_W];
    mp.vpn = start[VA_W-1:PAGE_W];
    mp.slot = -1;
    lowest_active = -1;
    for (int b = 0; b < BLOCK_BYTES; b++) mp.byte_elem[b] = -1;
    for (longint unsigned a = start; a < stop_addr; a++) begin
      int b;
      int e;
      int k;
      b = int'(a[BLOCK_W-1:0]);
      k = int'(a - start);
      e = owner[k];
      mp.byte_elem[b] = e;
      if (active[e]) begin
        mp.piece.bytes[b] = 1'b1;
        if (lowest_active < 0) begin
          lowest_active = e;
          mp.piece.fault_elem = ELEM_W'(e);
          mp.piece.fault_vaddr = a;
          mp.piece.field = FIELD_W'(int'(a - addr[e]) / elem_bytes);
        end
      end
      if (a == addr[e] + longint'(seg_bytes) - 1) begin
        if (!mp.piece.completes) mp.piece.elem_lo = ELEM_W'(e);
        mp.piece.completes = 1'b1;
        mp.piece.elem_hi = ELEM_W'(e);
      end
    end
    if (lowest_active < 0) mp.piece.fault_elem = ELEM_W'(owner_first);
    mp.piece.lookup = lowest_active >= 0;
    mp.piece.chain = addr[owner_first] < start;
    return mp;
  endfunction

  function void build_contiguous();
    longint unsigned start;
    longint unsigned stop_addr;
    longint unsigned cursor;
    int total;
    total = (evl() - vstart()) * seg_bytes;
    start = rec.start;
    stop_addr = start + longint'(total);
    cursor = start;
    while (cursor < stop_addr) begin
      longint unsigned block_end;
      longint unsigned piece_end;
      int owner[];
      block_end = (cursor | longint'(BLOCK_BYTES - 1)) + 1;
      piece_end = block_end < stop_addr ? block_end : stop_addr;
      owner = new[int'(piece_end - cursor)];
      foreach (owner[i]) owner[i] = vstart() + int'(cursor + longint'(i) - start) / seg_bytes;
      pieces.push_back(new_piece(cursor, piece_end, owner, owner[0]));
      cursor = piece_end;
    end
  endfunction

  function void build_separate();
    for (int e = vstart(); e < evl(); e++) begin
      longint unsigned cursor;
      longint unsigned stop_addr;
      if (!active[e]) begin
        // One empty piece completes a masked-off element
        mau_piece mp;
        int owner[];
        owner = new[1];
        owner[0] = e;
        mp = new_piece(addr[e], addr[e] + 1, owner, e);
        mp.piece.completes = 1'b1;
        mp.piece.elem_lo = ELEM_W'(e);
        mp.piece.elem_hi = ELEM_W'(e);
        mp.piece.chain = 1'b0;
        pieces.push_back(mp);
        continue;
      end
      if (misaligned[e]) begin
        mau_piece mp;
        mp = new();
        mp.piece = '0;
        mp.piece.rec = rec_idx_t'(index);
        mp.piece.store = rec.store;
        mp.piece.block = addr[e][VA_W-1:BLOCK_W];
        mp.piece.misaligned = 1'b1;
        mp.piece.completes = 1'b1;
        mp.piece.elem_lo = ELEM_W'(e);
        mp.piece.elem_hi = ELEM_W'(e);
        mp.piece.fault_elem = ELEM_W'(e);
        mp.piece.fault_vaddr = addr[e];
        mp.vpn = addr[e][VA_W-1:PAGE_W];
        mp.slot = -1;
        for (int b = 0; b < BLOCK_BYTES; b++) mp.byte_elem[b] = -1;
        pieces.push_back(mp);

        // The walk stops at a known fault
        return;
      end
      cursor = addr[e];
      stop_addr = addr[e] + longint'(seg_bytes);
      while (cursor < stop_addr) begin
        longint unsigned block_end;
        longint unsigned piece_end;
        int owner[];
        block_end = (cursor | longint'(BLOCK_BYTES - 1)) + 1;
        piece_end = block_end < stop_addr ? block_end : stop_addr;
        owner = new[int'(piece_end - cursor)];
        foreach (owner[i]) owner[i] = e;
        pieces.push_back(new_piece(cursor, piece_end, owner, e));
        cursor = piece_end;
      end
    end
  endfunction

  // Bytes of a piece below a stop
  function bit [BLOCK_BYTES-1:0] bytes_below(mau_piece mp, int limit);
    bit [BLOCK_BYTES-1:0] kept;
    kept = '0;
    for (int b = 0; b < BLOCK_BYTES; b++) begin
      kept[b] = mp.piece.bytes[b] && (mp.byte_elem[b] < limit);
    end
    return kept;
  endfunction

  // A piece that in-order issue may leave out
  function bit may_skip(int p, bit stop_known);
    mau_piece mp;
    mp = pieces[p];
    if (!mp.piece.lookup || mp.piece.misaligned) return 1;
    if (first_fault_piece >= 0 && p >= first_fault_piece) return 1;
    if (stop_known && bytes_below(mp, stop) == '0) return 1;
    return 0;
  endfunction
endclass
