// Op table

module avc_op_table
  import avc_pkg::*;
// The size parameters shadow the package sizes that give their defaults.
/* verilator lint_off VARHIDDEN */
#(
    parameter int NUM_ENTRIES = avc_pkg::NUM_ENTRIES,
    parameter int VLEN = avc_pkg::VLEN,
    parameter int MAX_GROUPS = avc_pkg::MAX_GROUPS,
    parameter int MAX_ELEMS = avc_pkg::MAX_ELEMS
)
/* verilator lint_on VARHIDDEN */
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input logic     i_alloc,
    input vcu_tag_t i_alloc_tag,
    input entry_t   i_alloc_entry,

    input logic                       i_retire,
    input vcu_tag_t                   i_retire_tag,
    input logic     [NUM_ENTRIES-1:0] i_kill_mask,
    input logic                       i_kill_dispatch,

    input logic                   i_decide_valid,
    input logic [NUM_ENTRIES-1:0] i_decided,
    input logic [NUM_ENTRIES-1:0] i_finished,
    input logic [NUM_ENTRIES-1:0] i_release_done,

    input logic        i_resolve_valid,
    input scalar_tag_t i_resolve_stag,

    output logic     [NUM_ENTRIES-1:0] o_valid,
    output entry_t                     o_entry         [NUM_ENTRIES],
    output vcu_tag_t                   o_head,
    output vcu_tag_t                   o_tail,
    output logic                       o_full,
    output logic     [NUM_ENTRIES-1:0] o_resolved,
    output logic                       o_reserved_valid,
    output vcu_tag_t                   o_reserved_tag
);

  localparam int ENTRY_BITS = $clog2(NUM_ENTRIES);

  typedef logic [ENTRY_BITS-1:0] index_t;

  if (NUM_ENTRIES != 2 ** ENTRY_BITS || NUM_ENTRIES > 2 ** TAG_W) begin : g_bad_entries
    $error("NUM_ENTRIES must be a power of two that fits vcu_tag_t");
  end
  if (VLEN < 32 || MAX_GROUPS > avc_pkg::MAX_GROUPS || MAX_ELEMS > avc_pkg::MAX_ELEMS)
  begin : g_bad_size
    $error("VLEN, MAX_GROUPS or MAX_ELEMS out of range");
  end

  logic [NUM_ENTRIES-1:0] valid_r;
  logic [NUM_ENTRIES-1:0] valid_nxt;
  logic [NUM_ENTRIES-1:0] resolved_r;
  logic [NUM_ENTRIES-1:0] resolved_nxt;
  index_t head_r;
  index_t head_nxt;
  index_t tail_r;
  index_t tail_nxt;
  logic full_r;
  logic full_nxt;
  logic reserved_valid_r;
  logic reserved_valid_nxt;
  index_t reserved_r;
  scalar_tag_t horizon_r;
  logic horizon_valid_r;
  entry_t entry_r[NUM_ENTRIES];

  // Decode allocate and retire
  index_t alloc_index;
  index_t retire_index;
  logic [NUM_ENTRIES-1:0] alloc_onehot;
  logic [NUM_ENTRIES-1:0] retire_onehot;
  logic retire_head;
  logic retire_reserved;

  assign alloc_index  = i_alloc_tag[ENTRY_BITS-1:0];
  assign retire_index = i_retire_tag[ENTRY_BITS-1:0];

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      alloc_onehot[entry]  = i_alloc && (alloc_index == index_t'(entry));
      retire_onehot[entry] = i_retire && (retire_index == index_t'(entry));
    end
  end

  assign retire_head = i_retire && (retire_index == head_r);
  assign retire_reserved = i_retire && reserved_valid_r && (retire_index == reserved_r);

  // Park a decided head that still owes work
  // The head moves on and the slot stays valid as the reserved slot, which the
  // tail never reaches while it is held, because the table is then full.
  logic head_owes;
  logic park;

  assign head_owes = !(i_finished[head_r] && i_release_done[head_r]);
  assign park = !reserved_valid_r && valid_r[head_r] && resolved_r[head_r] && i_decided[head_r]
      && head_owes;
  assign reserved_valid_nxt = park || (reserved_valid_r && !retire_reserved);

  // Rebuild bit 0 of the element-group mask
  // It always equals bit 0 of the group mask, so only one of them is stored.
  function automatic entry_t rebuilt(entry_t stored);
    rebuilt = stored;
    rebuilt.elem_group_mask[0] = stored.group_mask[0];
  endfunction

  // Store entries at dispatch
  // Evl, vstart and chain_valid are read by assertions only, so synthesis keeps
  // them out of the netlist along with the unread copy of the mask bit.
  localparam int KEPT_BITS = $bits(entry_t) - VL_W - VSTART_W - 2;

  for (genvar entry = 0; entry < NUM_ENTRIES; entry++) begin : g_entry
    logic   entry_clk;
    entry_t stored_r;

    avc_clock_gate #(
        .FLOPS(KEPT_BITS)
    ) u_gate (
        .i_clk    (i_clk),
        .i_enable (alloc_onehot[entry]),
        .i_test_en(i_test_en),
        .o_gclk   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      stored_r <= i_alloc_entry;
    end

    assign entry_r[entry] = rebuilt(stored_r);
  end

  // Find the oldest killed slot
  // The kill mask is a suffix of the table in age order, so its oldest slot is the only killed
  // slot whose predecessor survives. A mask that covers every slot leaves the table empty at the
  // new head. The dispatch of this cycle is killed by its own bit, which keeps the late allocate
  // off the rollback.
  logic [NUM_ENTRIES-1:0] kill_start;
  logic any_kill;
  logic kill_all;
  index_t kill_index;

  always_comb begin
    kill_index = '0;
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      kill_start[entry] = i_kill_mask[entry] && !i_kill_mask[(entry+NUM_ENTRIES-1)%NUM_ENTRIES];
      if (kill_start[entry]) kill_index = kill_index | index_t'(entry);
    end
  end

  assign any_kill = |i_kill_mask;
  assign kill_all = &i_kill_mask;

  // Move the pointers
  always_comb begin
    head_nxt = head_r + index_t'(retire_head || park);
    if (kill_all) begin
      tail_nxt = head_nxt;
    end else if (any_kill) begin
      tail_nxt = kill_index;
    end else begin
      tail_nxt = tail_r + index_t'(i_alloc && !i_kill_dispatch);
    end
  end

  // Update the valid bits
  // Allocation is applied after retirement, because a full table can dispatch into the slot
  // that its head frees in the same cycle.
  assign valid_nxt = ((valid_r & ~retire_onehot) | (alloc_onehot & {NUM_ENTRIES{!i_kill_dispatch}}))
      & ~i_kill_mask;
  assign full_nxt = &valid_nxt;

  // Resolve against the stored and the new horizon
  logic alloc_behind_stored;
  logic alloc_behind_new;
  logic [NUM_ENTRIES-1:0] behind_new;

  assign alloc_behind_stored = horizon_valid_r && !stag_older(horizon_r, i_alloc_entry.stag);
  assign alloc_behind_new = i_resolve_valid && !stag_older(i_resolve_stag, i_alloc_entry.stag);

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      behind_new[entry] = i_resolve_valid && !stag_older(i_resolve_stag, entry_r[entry].stag);
      if (alloc_onehot[entry]) begin
        resolved_nxt[entry] = alloc_behind_stored || alloc_behind_new;
      end else begin
        resolved_nxt[entry] = resolved_r[entry] || behind_new[entry];
      end
    end
    resolved_nxt = resolved_nxt & valid_nxt;
  end

  // Forget the horizon at a trap or trim decision
  // The scalar core gives the tags after the decided entry to new
  // instructions, which a stored horizon past it would resolve at dispatch.
  // A horizon presented in the same cycle still resolves the entries in the
  // table, but is not kept, because the tags it covers past the decided entry
  // are about to be reused.
  logic horizon_valid_nxt;

  assign horizon_valid_nxt = !i_decide_valid && (horizon_valid_r || i_resolve_valid);

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      resolved_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      full_r <= 1'b0;
      reserved_valid_r <= 1'b0;
      horizon_valid_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
      resolved_r <= resolved_nxt;
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      full_r <= full_nxt;
      reserved_valid_r <= reserved_valid_nxt;
      horizon_valid_r <= horizon_valid_nxt;
    end
  end

  // Hold the reserved tag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else if (park) begin
      reserved_r <= head_r;
    end
  end

  // Hold the horizon tag
  // The tag is left out of reset because horizon_valid_r qualifies every read of it.
  logic horizon_gclk;

  avc_clock_gate #(
      .FLOPS($bits(scalar_tag_t))
  ) u_horizon_gate (
      .i_clk    (i_clk),
      .i_enable (i_resolve_valid),
      .i_test_en(i_test_en),
      .o_gclk   (horizon_gclk)
  );

  always_ff @(posedge horizon_gclk) begin
    horizon_r <= i_resolve_stag;
  end

  // Drive outputs
  assign o_valid = valid_r;
  assign o_entry = entry_r;
  assign o_head = vcu_tag_t'(head_r);
  assign o_tail = vcu_tag_t'(tail_r);
  assign o_full = full_r;
  assign o_resolved = resolved_r;
  assign o_reserved_valid = reserved_valid_r;
  assign o_reserved_tag = vcu_tag_t'(reserved_r);

  // Count the flops clocked in this cycle
`ifndef SYNTHESIS
  // Valid and resolved bits, pointers, the reserved slot and the horizon valid
  localparam int UNGATED_FLOPS = 2 * NUM_ENTRIES + 3 * ENTRY_BITS + 3;

  int unsigned total_flops;
  int unsigned enabled_flops;
  int unsigned entry_total[NUM_ENTRIES];
  int unsigned entry_enabled[NUM_ENTRIES];

  for (genvar entry = 0; entry < NUM_ENTRIES; entry++) begin : g_entry_count
    assign entry_total[entry]   = g_entry[entry].u_gate.total_flops;
    assign entry_enabled[entry] = g_entry[entry].u_gate.enabled_flops;
  end

  always_comb begin
    total_flops   = UNGATED_FLOPS + u_horizon_gate.total_flops;
    enabled_flops = UNGATED_FLOPS + u_horizon_gate.enabled_flops;
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      total_flops += entry_total[entry];
      enabled_flops += entry_enabled[entry];
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS

  function automatic index_t age(index_t entry, index_t head);
    return entry - head;
  endfunction

  logic [NUM_ENTRIES-1:0] occupied_expected;
  logic [NUM_ENTRIES-1:0] reserved_onehot;
  logic [NUM_ENTRIES-1:0] kill_outside;
  logic [NUM_ENTRIES-1:0] kill_suffix_break;
  index_t youngest;

  always_comb begin
    youngest = tail_r - index_t'(1);
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      reserved_onehot[entry] = reserved_valid_r && (reserved_r == index_t'(entry));
      occupied_expected[entry] = full_r || reserved_onehot[entry] ||
          (age(index_t'(entry), head_r) < age(tail_r, head_r));
      kill_outside[entry] = i_kill_mask[entry] && (!valid_r[entry] || reserved_onehot[entry]);
      kill_suffix_break[entry] = i_kill_mask[entry] && (index_t'(entry) != youngest)
          && !i_kill_mask[(entry+1)%NUM_ENTRIES];
    end
  end

  a_valid_matches_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == occupied_expected);

  a_reserved_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserved_valid_r |-> valid_r[reserved_r] && resolved_r[reserved_r]
      && reserved_r == head_r - index_t'(1));

  a_reserved_never_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserved_valid_r && i_alloc && alloc_index == reserved_r |-> retire_reserved);

  a_reserved_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserved_valid_r |-> !i_kill_mask[reserved_r]);

  a_reserved_retires_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_head |-> !reserved_valid_r);

  a_retire_head_or_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> retire_head || retire_reserved);

  a_park_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park |-> !i_kill_mask[head_r] && !i_retire);

  a_park_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      park |=> reserved_valid_r && reserved_r == $past(
      head_r
  ));

  a_full_matches_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r == (&valid_r));

  a_alloc_at_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> alloc_index == tail_r);

  a_alloc_upper_tag_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> 32'(i_alloc_tag) < NUM_ENTRIES);

  a_alloc_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> !valid_r[alloc_index] || retire_onehot[alloc_index]);

  a_retire_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> valid_r[retire_index]);

  a_retire_resolved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> resolved_r[retire_index]);

  a_kill_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kill_outside == '0);

  a_kill_suffix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kill_suffix_break == '0);

  a_kill_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      any_kill |-> i_kill_mask[youngest] && (!i_alloc || i_kill_dispatch));

  a_kill_not_retiring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_kill_mask & retire_onehot) == '0);

  a_kill_start_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(kill_start));

  a_resolved_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (resolved_r & ~valid_r) == '0);

  logic horizon_backward;

  assign horizon_backward = i_resolve_valid && horizon_valid_r && stag_older(
      i_resolve_stag, horizon_r
  );

  a_horizon_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !horizon_backward);

  a_mask_bit_zero_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> i_alloc_entry.elem_group_mask[0] == i_alloc_entry.group_mask[0]);

`endif

endmodule
