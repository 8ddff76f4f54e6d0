// Mask and index operand buffer

module avc_mau_operand
  import avc_pkg::*;
  import avc_mau_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input  logic         i_opnd_valid,
    input  mau_operand_t i_opnd,
    output logic         o_opnd_ready,

    input logic                          i_alloc,
    input rec_idx_t                      i_alloc_rec,
    // Only the shape fields of a new record are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input mau_record_t                   i_alloc_record,
    input mau_record_t                   i_rec         [NUM_RECORDS],
    input rec_state_t                    i_rec_state   [NUM_RECORDS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [NUM_RECORDS-1:0] i_rec_older   [NUM_RECORDS],

    input logic [NUM_RECORDS-1:0] i_rec_kill_now,
    input logic [NUM_RECORDS-1:0] i_rec_stop_now,
    input logic [NUM_ENTRIES-1:0] i_drain_killed,

    input logic     i_walk_end,
    input rec_idx_t i_walk_end_rec,

    input rec_idx_t              i_opnd_rec,
    input logic                  i_idx_req_valid,
    input logic     [ELEM_W-1:0] i_idx_req_elem,

    output logic              o_mask_valid,
    output logic   [VLEN-1:0] o_mask,
    output logic              o_idx_valid,
    output vaddr_t            o_idx_value,

    output logic [NUM_RECORDS-1:0] o_rec_busy,

    output logic [MAU_ERR_W-1:0] o_error
);

  localparam int MASK_DEPTH = 2;
  localparam int INDEX_DEPTH = 2;
  localparam int REG_ELEMS_LOG2 = $clog2(VLEN / 8);
  localparam int MAX_REGS = 8;
  localparam int REG_W = $clog2(MAX_REGS);
  localparam int COUNT_W = $clog2(MAX_REGS + 1);

  typedef logic [REG_W-1:0] reg_t;

  // Find the index register that holds an element
  function automatic reg_t index_reg(logic [VL_W-1:0] elem, eew_e idx_eew);
    return reg_t'(elem >> (REG_ELEMS_LOG2 - int'(idx_eew)));
  endfunction

  logic [NUM_RECORDS-1:0] owe_mask_r;
  logic [COUNT_W-1:0] owe_index_r[NUM_RECORDS];
  reg_t next_reg_r[NUM_RECORDS];

  // Mark the records that end their beats in this cycle
  // A record whose walk has ended, or that is stopped, discards the beats it still owes.
  logic [NUM_RECORDS-1:0] drop_now;
  logic [NUM_RECORDS-1:0] discard;
  logic [NUM_RECORDS-1:0] owing;

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      drop_now[r] = (i_walk_end && i_walk_end_rec == rec_idx_t'(r)) || i_rec_kill_now[r]
          || i_rec_stop_now[r];
      discard[r] = i_rec_state[r].walk_done || i_rec_state[r].stop_valid;
      owing[r] = i_rec_state[r].valid && (owe_mask_r[r] || owe_index_r[r] != '0);
    end
  end

  // Find the oldest record that owes a beat
  logic [NUM_RECORDS-1:0] expect_onehot;
  logic expect_valid;
  rec_idx_t expect_rec;

  always_comb begin
    expect_rec = '0;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      expect_onehot[r] = owing[r] && ((i_rec_older[r] & owing) == '0);
      if (expect_onehot[r]) expect_rec = rec_idx_t'(r);
    end
  end

  assign expect_valid = owing != '0;

  // Keep the buffered beats
  logic [MASK_DEPTH-1:0] mask_valid_r;
  rec_idx_t mask_rec_r[MASK_DEPTH];
  logic [VLEN-1:0] mask_data_r[MASK_DEPTH];
  logic [INDEX_DEPTH-1:0] index_valid_r;
  rec_idx_t index_rec_r[INDEX_DEPTH];
  reg_t index_reg_r[INDEX_DEPTH];
  logic [VLEN-1:0] index_data_r[INDEX_DEPTH];

  logic mask_room;
  logic index_room;
  logic [MASK_DEPTH-1:0] mask_write;
  logic [INDEX_DEPTH-1:0] index_write;

  assign mask_room  = !(&mask_valid_r);
  assign index_room = !(&index_valid_r);

  // Take the beat
  logic take;
  logic match;
  logic keep;
  logic killed_beat;
  logic beat_error;

  // While no record owes a beat, only a beat of a killed tag is taken. A beat can arrive before
  // its instruction, and it must wait for its record rather than be dropped as unexpected.
  assign o_opnd_ready = i_rst_n && (expect_valid
      ? discard[expect_rec] || (owe_mask_r[expect_rec] ? mask_room : index_room)
      : i_opnd_valid && i_drain_killed[i_opnd.tag]);
  assign take = i_opnd_valid && o_opnd_ready;
  assign match = expect_valid && (i_opnd.tag == i_rec[expect_rec].tag)
      && !i_rec_kill_now[expect_rec];
  assign keep = take && match && !discard[expect_rec] && !drop_now[expect_rec];
  assign killed_beat = !match && i_drain_killed[i_opnd.tag];
  assign beat_error = take && !match && !killed_beat;

  // Pick the entry that the beat fills
  always_comb begin
    mask_write = '0;
    for (int e = MASK_DEPTH - 1; e >= 0; e--) begin
      if (!mask_valid_r[e]) begin
        mask_write = '0;
        mask_write[e] = keep && owe_mask_r[expect_rec];
      end
    end
    index_write = '0;
    for (int e = INDEX_DEPTH - 1; e >= 0; e--) begin
      if (!index_valid_r[e]) begin
        index_write = '0;
        index_write[e] = keep && !owe_mask_r[expect_rec];
      end
    end
  end

  // Store the beat data
  for (genvar e = 0; e < MASK_DEPTH; e++) begin : g_mask
    logic gclk;

    avc_clock_gate #(
        .FLOPS(REC_W + VLEN)
    ) u_gate (
        .i_clk    (i_clk),
        .i_enable (mask_write[e]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    rec_idx_t rec_r;
    logic [VLEN-1:0] data_r;

    always_ff @(posedge gclk) begin
      rec_r  <= expect_rec;
      data_r <= i_opnd.data;
    end

    assign mask_rec_r[e]  = rec_r;
    assign mask_data_r[e] = data_r;
  end

  for (genvar e = 0; e < INDEX_DEPTH; e++) begin : g_index
    logic gclk;

    avc_clock_gate #(
        .FLOPS(REC_W + REG_W + VLEN)
    ) u_gate (
        .i_clk    (i_clk),
        .i_enable (index_write[e]),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    rec_idx_t rec_r;
    reg_t reg_r;
    logic [VLEN-1:0] data_r;

    always_ff @(posedge gclk) begin
      rec_r  <= expect_rec;
      reg_r  <= next_reg_r[expect_rec];
      data_r <= i_opnd.data;
    end

    assign index_rec_r[e]  = rec_r;
    assign index_reg_r[e]  = reg_r;
    assign index_data_r[e] = data_r;
  end

  // Look up the walk's mask
  always_comb begin
    o_mask_valid = 1'b0;
    o_mask = mask_data_r[0];
    for (int e = 0; e < MASK_DEPTH; e++) begin
      if (mask_valid_r[e] && mask_rec_r[e] == i_opnd_rec) begin
        o_mask_valid = 1'b1;
        o_mask = mask_data_r[e];
      end
    end
  end

  // Look up the walk's index element
  eew_e walk_idx_eew;
  reg_t walk_reg;
  logic [INDEX_DEPTH-1:0] index_hit;
  logic [VLEN-1:0] index_beat;

  assign walk_idx_eew = i_rec[i_opnd_rec].idx_eew;
  assign walk_reg = index_reg({1'b0, i_idx_req_elem}, walk_idx_eew);

  always_comb begin
    index_beat = index_data_r[0];
    for (int e = 0; e < INDEX_DEPTH; e++) begin
      index_hit[e] = index_valid_r[e] && index_rec_r[e] == i_opnd_rec && index_reg_r[e] == walk_reg;
      if (index_hit[e]) index_beat = index_data_r[e];
    end
  end

  assign o_idx_valid = index_hit != '0;

  // Select the element and zero-extend it
  logic [ VLEN/8-1:0][ 7:0] beat_8;
  logic [VLEN/16-1:0][15:0] beat_16;
  logic [VLEN/32-1:0][31:0] beat_32;
  logic [VLEN/64-1:0][63:0] beat_64;

  assign beat_8  = index_beat;
  assign beat_16 = index_beat;
  assign beat_32 = index_beat;
  assign beat_64 = index_beat;

  always_comb begin
    case (walk_idx_eew)
      EEW_8:   o_idx_value = VA_W'(beat_8[i_idx_req_elem[REG_ELEMS_LOG2-1:0]]);
      EEW_16:  o_idx_value = VA_W'(beat_16[i_idx_req_elem[REG_ELEMS_LOG2-2:0]]);
      EEW_32:  o_idx_value = VA_W'(beat_32[i_idx_req_elem[REG_ELEMS_LOG2-3:0]]);
      default: o_idx_value = beat_64[i_idx_req_elem[REG_ELEMS_LOG2-4:0]];
    endcase
  end

  // Free the beats the walk no longer needs
  // An index beat is freed once the walk asks for an element of a later register.
  logic [ MASK_DEPTH-1:0] mask_free;
  logic [INDEX_DEPTH-1:0] index_free;

  always_comb begin
    for (int e = 0; e < MASK_DEPTH; e++) begin
      mask_free[e] = mask_valid_r[e] && drop_now[mask_rec_r[e]];
    end
    for (int e = 0; e < INDEX_DEPTH; e++) begin
      index_free[e] = index_valid_r[e] && (drop_now[index_rec_r[e]]
          || (i_idx_req_valid && index_rec_r[e] == i_opnd_rec && walk_reg > index_reg_r[e]));
    end
  end

  // Count the beats each record owes
  reg_t alloc_first;
  reg_t alloc_last;
  logic [COUNT_W-1:0] alloc_count;

  assign alloc_first = index_reg(VL_W'(i_alloc_record.vstart), i_alloc_record.idx_eew);
  assign alloc_last = index_reg(i_alloc_record.evl - VL_W'(1), i_alloc_record.idx_eew);
  assign alloc_count = (i_alloc_record.mem_mode == MEM_INDEXED)
      ? COUNT_W'(alloc_last) - COUNT_W'(alloc_first) + COUNT_W'(1) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owe_mask_r <= '0;
      mask_valid_r <= '0;
      index_valid_r <= '0;
      for (int r = 0; r < NUM_RECORDS; r++) begin
        owe_index_r[r] <= '0;
        next_reg_r[r]  <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RECORDS; r++) begin
        if (i_alloc && i_alloc_rec == rec_idx_t'(r)) begin
          owe_mask_r[r]  <= i_alloc_record.masked;
          owe_index_r[r] <= alloc_count;
          next_reg_r[r]  <= alloc_first;
        end else if (i_rec_kill_now[r]) begin
          owe_mask_r[r]  <= 1'b0;
          owe_index_r[r] <= '0;
        end else if (take && match && expect_rec == rec_idx_t'(r)) begin
          if (owe_mask_r[r]) begin
            owe_mask_r[r] <= 1'b0;
          end else begin
            owe_index_r[r] <= owe_index_r[r] - COUNT_W'(1);
            next_reg_r[r]  <= next_reg_r[r] + reg_t'(1);
          end
        end
      end
      mask_valid_r  <= (mask_valid_r & ~mask_free) | mask_write;
      index_valid_r <= (index_valid_r & ~index_free) | index_write;
    end
  end

  // Report the records still held here
  always_comb begin
    o_rec_busy = owing;
    for (int e = 0; e < MASK_DEPTH; e++) begin
      if (mask_valid_r[e]) o_rec_busy[mask_rec_r[e]] = 1'b1;
    end
    for (int e = 0; e < INDEX_DEPTH; e++) begin
      if (index_valid_r[e]) o_rec_busy[index_rec_r[e]] = 1'b1;
    end
  end

  // Flag an unexpected beat
  logic beat_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_error_r <= 1'b0;
    end else begin
      beat_error_r <= beat_error;
    end
  end

  always_comb begin
    o_error = '0;
    o_error[MERR_OPERAND] = beat_error_r;
  end

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Owed beats, entry valid bits and the error pulse
  localparam int UNGATED_FLOPS = NUM_RECORDS * (1 + COUNT_W + REG_W) + MASK_DEPTH + INDEX_DEPTH + 1;

  int unsigned total_flops;
  int unsigned enabled_flops;
  int unsigned entry_total[MASK_DEPTH+INDEX_DEPTH];
  int unsigned entry_enabled[MASK_DEPTH+INDEX_DEPTH];

  for (genvar e = 0; e < MASK_DEPTH; e++) begin : g_mask_count
    assign entry_total[e]   = g_mask[e].u_gate.total_flops;
    assign entry_enabled[e] = g_mask[e].u_gate.enabled_flops;
  end

  for (genvar e = 0; e < INDEX_DEPTH; e++) begin : g_index_count
    assign entry_total[MASK_DEPTH+e]   = g_index[e].u_gate.total_flops;
    assign entry_enabled[MASK_DEPTH+e] = g_index[e].u_gate.enabled_flops;
  end

  always_comb begin
    total_flops   = UNGATED_FLOPS;
    enabled_flops = UNGATED_FLOPS;
    for (int e = 0; e < MASK_DEPTH + INDEX_DEPTH; e++) begin
      total_flops += entry_total[e];
      enabled_flops += entry_enabled[e];
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_opnd_ready);

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !beat_error);

  a_unowed_beat_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && !expect_valid |-> i_drain_killed[i_opnd.tag]);

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_opnd_valid && !o_opnd_ready ##1 i_opnd_valid && !i_drain_killed[i_opnd.tag]
      |-> $stable(
      i_opnd
  ));

  a_kept_beat_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      keep |-> (owe_mask_r[expect_rec] ? mask_room : index_room));

  a_one_mask_per_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &mask_valid_r |-> mask_rec_r[0] != mask_rec_r[1]);

  a_index_registers_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &index_valid_r && index_rec_r[0] == index_rec_r[1] |-> index_reg_r[0] != index_reg_r[1]);

  a_buffered_beats_of_valid_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!mask_valid_r[0] || i_rec_state[mask_rec_r[0]].valid)
      && (!mask_valid_r[1] || i_rec_state[mask_rec_r[1]].valid)
      && (!index_valid_r[0] || i_rec_state[index_rec_r[0]].valid)
      && (!index_valid_r[1] || i_rec_state[index_rec_r[1]].valid));

  a_owed_index_registers_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc && i_alloc_record.mem_mode == MEM_INDEXED |-> alloc_last >= alloc_first);
`endif

endmodule
