// Pin bundles and shared helpers

// Every input of avc_mau for one cycle
typedef struct packed {
  logic rst_n;
  logic test_en;
  logic instr_valid;
  mau_instr_t instr;
  logic opnd_valid;
  mau_operand_t opnd;
  logic tlb_req_ready;
  logic tlb_rsp_valid;
  tlb_rsp_t tlb_rsp;
  logic kill_valid;
  logic [NUM_ENTRIES-1:0] kill_mask;
  logic ans_event_valid;
  answer_t ans_event;
  logic irq_accept_valid;
  irq_accept_t irq_accept;
  logic rel_valid;
  release_t rel;
  logic ret_valid;
  retire_t ret;
  logic mem_ready;
} mau_in_t;

// Every output of avc_mau for one cycle
typedef struct packed {
  logic instr_ready;
  logic opnd_ready;
  logic tlb_req_valid;
  tlb_req_t tlb_req;
  logic [XLATE_PORTS-1:0] xlate_valid;
  xlate_t [XLATE_PORTS-1:0] xlate;
  logic mem_valid;
  mem_access_t mem;
  logic [MAU_ERR_W-1:0] err_status;
} mau_out_t;

// Internal events that the ports cannot show, set by the bench each cycle
typedef struct packed {
  logic records_full;
  logic slots_full;
  logic queue_full;
  logic queue_busy;
  logic slot_reuse;
  logic slot_reuse_done;
  logic finish_clean;

  // Operand unit inputs, for the beat buffers
  logic opnd_inputs;
  logic alloc;
  rec_idx_t alloc_rec;
  rec_idx_t opnd_rec;
  logic idx_req_valid;
  logic [ELEM_W-1:0] idx_req_elem;
  logic walk_end;
  rec_idx_t walk_end_rec;
  logic [NUM_RECORDS-1:0] rec_kill_now;
  logic [NUM_RECORDS-1:0] rec_stop_now;
} mau_probe_t;

// One memory access of the walk, as the reference model expects it
typedef struct {
  logic [VA_W-1:0] vblock;
  logic [BLOCK_BYTES-1:0] bytes;
  int elem_of[BLOCK_BYTES];
  int field_of[BLOCK_BYTES];
  bit misaligned;
  bit fault;
  bit last;
} mau_piece_t;

// Far-future cycle for conditions not met yet
localparam int NEVER = 32'h3fff_ffff;

// Mask beats and index beats that the MAU holds, each
localparam int BEAT_BUFFER_DEPTH = 2;

function automatic int max2(int a, int b);
  return a > b ? a : b;
endfunction

function automatic int min2(int a, int b);
  return a < b ? a : b;
endfunction

function automatic int urange(int lo, int hi);
  if (hi <= lo) return lo;
  return lo + int'($urandom_range(hi - lo, 0));
endfunction

function automatic bit chance(int pct);
  return int'($urandom_range(99, 0)) < pct;
endfunction

function automatic int eew_bytes(eew_e eew);
  return 1 << int'(eew);
endfunction

function automatic logic [63:0] rand64();
  return {$urandom(), $urandom()};
endfunction

// Random fill for idle payloads and reset cycles
`define mau_random_fill(TYPE) \
  function automatic TYPE random_``TYPE(); \
    logic [$bits(TYPE)+31:0] raw; \
    for (int i = 0; i < $bits(TYPE); i += 32) raw[i+:32] = $urandom(); \
    return TYPE'(raw[$bits(TYPE)-1:0]); \
  endfunction

`mau_random_fill(mau_in_t)
`mau_random_fill(mau_instr_t)
`mau_random_fill(mau_operand_t)
`mau_random_fill(tlb_rsp_t)
`mau_random_fill(answer_t)
`mau_random_fill(irq_accept_t)
`mau_random_fill(release_t)
`mau_random_fill(retire_t)
