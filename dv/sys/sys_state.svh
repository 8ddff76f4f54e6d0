// Register file and memory models

localparam int SYS_REGS = 32;

class sys_regfile;
  logic [VLEN-1:0] regs[SYS_REGS];

  // Writes land at the end of the cycle, after its reads
  bit trace;
  int staged_reg[$];
  logic [VLEN-1:0] staged_data[$];
  logic [VLEN-1:0] staged_mask[$];

  function void randomize_all();
    foreach (regs[r])
      for (int w = 0; w < VLEN / 32; w++) regs[r][w*32+:32] = $urandom();
  endfunction

  function void copy_from(sys_regfile other);
    regs = other.regs;
  endfunction

  // Element i of a register group
  function logic [63:0] elem(int base, int i, eew_e eew);
    int per = elems_per_group(eew);
    int bits = eew_bits(eew);
    logic [VLEN-1:0] r = regs[(base + i / per) % SYS_REGS];
    return trunc_bits(64'(r >> ((i % per) * bits)), bits);
  endfunction

  function void set_elem(int base, int i, eew_e eew, logic [63:0] value);
    int per = elems_per_group(eew);
    int bits = eew_bits(eew);
    int r = (base + i / per) % SYS_REGS;
    for (int b = 0; b < bits; b++) regs[r][(i % per) * bits + b] = value[b];
  endfunction

  function bit bit_at(int r, int i);
    return regs[r % SYS_REGS][i];
  endfunction

  function void set_bit(int r, int i, bit value);
    regs[r % SYS_REGS][i] = value;
  endfunction

  function void stage(int r, logic [VLEN-1:0] data, logic [VLEN-1:0] mask);
    staged_reg.push_back(r);
    staged_data.push_back(data);
    staged_mask.push_back(mask);
  endfunction

  function void commit();
    foreach (staged_reg[k]) begin
      int r = staged_reg[k] % SYS_REGS;
      regs[r] = (regs[r] & ~staged_mask[k]) | (staged_data[k] & staged_mask[k]);
      if (trace) $display("  write v%0d mask %h now %h", r, staged_mask[k], regs[r]);
    end
    staged_reg.delete();
    staged_data.delete();
    staged_mask.delete();
  endfunction
endclass

// Byte memory by physical address. A byte never written reads a pattern of its address, or the
// byte of the memory below when this one only holds the writes of instructions in flight.
class sys_memory;
  logic [7:0] bytes[logic [PA_W-1:0]];
  sys_memory below;

  static function logic [7:0] pattern(logic [PA_W-1:0] addr);
    logic [31:0] mix = 32'(addr) * 32'h9e37_79b1 ^ 32'(addr >> 29);
    return mix[23:16] ^ mix[7:0];
  endfunction

  function logic [7:0] read(logic [PA_W-1:0] addr);
    if (bytes.exists(addr)) return bytes[addr];
    if (below != null) return below.read(addr);
    return pattern(addr);
  endfunction

  function void write(logic [PA_W-1:0] addr, logic [7:0] value);
    bytes[addr] = value;
  endfunction

  function void copy_from(sys_memory other);
    bytes = other.bytes;
  endfunction
endclass
