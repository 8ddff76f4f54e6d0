// Register file and operand consumer

class issue_rf_model;
  logic [VLEN-1:0] value[NUM_REGS];
  issue_instr writer[NUM_REGS];
  int write_cycle[NUM_REGS];
  int writes;
  int stamp;

  function new();
    for (int r = 0; r < NUM_REGS; r++) begin
      value[r] = random_vreg();
      writer[r] = null;
      write_cycle[r] = -1;
    end
  endfunction

  // Every write gets a value no other write had
  function logic [VLEN-1:0] fresh(int r, int cycle);
    logic [VLEN-1:0] data = random_vreg();
    stamp++;
    data[63:0] = {8'(r), 24'(cycle), 32'(stamp)};
    return data;
  endfunction

  function void write(int r, issue_instr instr, int cycle);
    value[r] = fresh(r, cycle);
    writer[r] = instr;
    write_cycle[r] = cycle;
    writes++;
  endfunction
endclass

class issue_mau_model;
  int ready_pct = 100;
  bit hold_low;

  function logic ready();
    if (hold_low) return 1'b0;
    return chance(ready_pct);
  endfunction
endclass
