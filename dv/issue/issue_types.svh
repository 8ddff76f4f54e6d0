// Pin bundles and shared helpers

// Every input of avc_issue for one cycle
typedef struct packed {
  logic rst_n;
  logic test_en;
  logic disp_valid;
  issue_disp_t disp;
  logic [NUM_FUS-1:0] step_ready;
  logic [NUM_FUS-1:0] cpl_valid;
  complete_t [NUM_FUS-1:0] cpl;
  logic kill_valid;
  logic [NUM_ENTRIES-1:0] kill_mask;
  logic ans_event_valid;
  answer_t ans_event;
  logic irq_accept_valid;
  irq_accept_t irq_accept;
  logic ret_valid;
  retire_t ret;
  logic [VLEN-1:0] rf_read_data;
  logic opnd_ready;
} issue_in_t;

// Every output of avc_issue for one cycle
typedef struct packed {
  logic [NUM_FUS-1:0] step_valid;
  issue_step_t [NUM_FUS-1:0] step;
  logic rf_read_valid;
  vreg_t rf_read_reg;
  logic opnd_valid;
  mau_operand_t opnd;
  logic [ISSUE_ERR_W-1:0] err_status;
} issue_out_t;

// One step as the reference model expects it; group is the full group number
typedef struct packed {
  int group;
  int field;
  int elem_lo;
  int elem_hi;
  logic [NUM_LANES-1:0] lanes;
  logic first;
  logic last;
  vreg_t dst_reg;
  vreg_t [NUM_SRCS-1:0] src_reg;
  reg_mask_t read_regs;
  reg_mask_t write_regs;
} issue_ref_step_t;

// Instruction templates of the dispatch source
typedef enum int {
  KIND_ARITH,
  KIND_MULADD,
  KIND_WIDEN,
  KIND_WIDEN_WIDE,
  KIND_NARROW,
  KIND_GATHER,
  KIND_SLIDE,
  KIND_COMPRESS,
  KIND_REDUCE,
  KIND_COMPARE,
  KIND_SPLAT,
  KIND_SCALAR,
  KIND_MOVE_WHOLE,
  KIND_LOAD,
  KIND_LOAD_INDEX,
  KIND_STORE,
  KIND_STORE_INDEX,
  KIND_DIRECTED
} issue_kind_e;
localparam int NUM_KINDS = 18;

// How a stop reached an instruction
typedef enum int {
  STOP_NONE,
  STOP_TRAP,
  STOP_TRIM,
  STOP_IRQ,
  STOP_IRQ_HEAD
} issue_stop_e;

// Far-future cycle for conditions not met yet
localparam int NEVER = 32'h3fff_ffff;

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

function automatic int eew_bits(eew_e eew);
  return 8 << int'(eew);
endfunction

// Elements of one register at an EEW
function automatic int reg_elems(eew_e eew);
  return VLEN / eew_bits(eew);
endfunction

function automatic int pop32(reg_mask_t mask);
  int count = 0;
  for (int r = 0; r < NUM_REGS; r++) count += int'(mask[r]);
  return count;
endfunction

function automatic string regs_text(reg_mask_t mask);
  string text = "";
  for (int r = 0; r < NUM_REGS; r++)
    if (mask[r]) text = {text, text == "" ? "" : ",", $sformatf("v%0d", r)};
  return text == "" ? "-" : text;
endfunction

function automatic reg_mask_t reg_bit(int r);
  reg_mask_t mask = '0;
  mask[((r % NUM_REGS) + NUM_REGS) % NUM_REGS] = 1'b1;
  return mask;
endfunction

// Random fill for idle payloads and reset cycles
`define issue_random_fill(TYPE) \
  function automatic TYPE random_``TYPE(); \
    logic [$bits(TYPE)+31:0] raw; \
    for (int i = 0; i < $bits(TYPE); i += 32) raw[i+:32] = $urandom(); \
    return TYPE'(raw[$bits(TYPE)-1:0]); \
  endfunction

`issue_random_fill(issue_in_t)
`issue_random_fill(issue_disp_t)
`issue_random_fill(complete_t)
`issue_random_fill(answer_t)
`issue_random_fill(irq_accept_t)
`issue_random_fill(retire_t)

function automatic logic [VLEN-1:0] random_vreg();
  logic [VLEN-1:0] value;
  for (int i = 0; i < VLEN; i += 32) value[i+:32] = $urandom();
  return value;
endfunction
