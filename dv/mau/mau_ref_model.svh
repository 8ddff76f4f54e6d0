// Memory address unit reference model

class mau_ref_model;
  mau_page_map map;

  function new(mau_page_map map);
    this.map = map;
  endfunction

  function logic [CAUSE_W-1:0] page_cause(mau_op op, logic [VPN_W-1:0] vpn);
    return fault_cause(op.store, map.get(vpn).access);
  endfunction

  // Walk the instruction into pieces and settle every element
  function void build(mau_op op);
    bit misaligned_base;
    op.pieces.delete();
    op.pages.delete();
    op.fault_elem = op.evl;
    op.first_fault_piece = 0;
    foreach (op.elem_fault[i]) op.elem_fault[i] = 1'b0;
    if (!op.has_elements()) return;

    // Pieces in walk order
    if (op.contiguous()) begin
      logic [VA_W-1:0] start = op.addr(op.vstart, 0);
      logic [VA_W-1:0] stop = op.addr(op.evl - 1, op.nf - 1) + VA_W'(op.eb());
      misaligned_base = op.base % op.eb() != 0;
      for (logic [VA_W-1:0] n = 0; n < blocks_between(start, stop); n++)
        add_piece(op, (start >> BLOCK_W) + n, start, stop, misaligned_base, 1'b1, -1);
    end else begin
      for (int i = op.vstart; i < op.evl; i++) begin
        logic [VA_W-1:0] start = op.addr(i, 0);
        logic [VA_W-1:0] stop = start + VA_W'(op.nf * op.eb());
        bit misaligned = start % op.eb() != 0;
        for (logic [VA_W-1:0] n = 0; n < blocks_between(start, stop); n++)
          add_piece(op, (start >> BLOCK_W) + n, start, stop, misaligned, 1'b0, i);
      end
    end
    op.pieces[op.pieces.size()-1].last = 1'b1;

    // Faults of every active element, from its lowest faulting byte
    for (int i = op.vstart; i < op.evl; i++) begin
      logic [VA_W-1:0] first;
      if (!op.active(i)) continue;
      first = op.addr(i, 0);
      if (first % op.eb() != 0) begin
        op.elem_fault[i] = 1'b1;
        op.elem_cause[i] = misaligned_cause(op.store);
        op.elem_tval[i] = first;
      end else begin
        for (int k = 0; k < op.nf * op.eb(); k++) begin
          logic [VA_W-1:0] a = first + VA_W'(k);
          if (map.faults(a[VA_W-1:PAGE_W], op.store)) begin
            op.elem_fault[i] = 1'b1;
            op.elem_cause[i] = page_cause(op, a[VA_W-1:PAGE_W]);
            op.elem_tval[i] = a;
            break;
          end
        end
      end
      if (op.elem_fault[i] && op.fault_elem == op.evl) op.fault_elem = i;
    end

    // Accesses stop at the first faulting piece
    op.first_fault_piece = op.pieces.size();
    foreach (op.pieces[k])
      if (op.pieces[k].fault) begin
        op.first_fault_piece = k;
        break;
      end
  endfunction

  // Blocks touched by [start, stop), modulo 2^64
  function logic [VA_W-1:0] blocks_between(logic [VA_W-1:0] start, logic [VA_W-1:0] stop);
    logic [BLOCK_ADDR_W-1:0] first = start >> BLOCK_W;
    logic [BLOCK_ADDR_W-1:0] last = (stop - 1) >> BLOCK_W;
    return VA_W'(BLOCK_ADDR_W'(last - first)) + 1;
  endfunction

  // Add the piece of [start, stop) in one block
  function void add_piece(mau_op op, logic [VA_W-1:0] block, logic [VA_W-1:0] start,
                          logic [VA_W-1:0] stop, bit misaligned, bit contiguous, int element);
    mau_piece_t p;
    bit any = 1'b0;
    p.vblock = VA_W'(BLOCK_ADDR_W'(block));
    p.bytes = '0;
    p.misaligned = misaligned;
    p.last = 1'b0;
    for (int b = 0; b < BLOCK_BYTES; b++) begin
      logic [VA_W-1:0] a = {block, BLOCK_W'(b)};
      int elem;
      int field;
      p.elem_of[b] = -1;
      p.field_of[b] = -1;
      if (a - start >= stop - start) continue;
      if (contiguous) begin
        longint offset = longint'(a - op.base) / op.eb();
        elem = int'(offset / op.nf);
        field = int'(offset % op.nf);
      end else begin
        elem = element;
        field = int'(a - start) / op.eb();
      end
      if (!op.active(elem)) continue;
      p.bytes[b] = 1'b1;
      p.elem_of[b] = elem;
      p.field_of[b] = field;
      any = 1'b1;
    end
    if (any && !misaligned) op.pages[block[BLOCK_ADDR_W-1:PAGE_W-BLOCK_W]] = 1'b1;
    p.fault = any && (misaligned || map.faults(block[BLOCK_ADDR_W-1:PAGE_W-BLOCK_W], op.store));
    op.pieces.push_back(p);
  endfunction
endclass
