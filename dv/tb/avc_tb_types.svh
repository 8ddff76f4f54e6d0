// Pin bundles and shared helpers

// Every input of avc_vcu for one cycle
typedef struct packed {
  logic rst_n;
  logic test_en;
  logic disp_valid;
  dispatch_t disp;
  logic resolve_valid;
  scalar_tag_t resolve_stag;
  logic flush_valid;
  scalar_tag_t flush_stag;
  logic [NUM_FUS-1:0] wr_req_valid;
  write_req_t [NUM_FUS-1:0] wr_req;
  logic [NUM_FUS-1:0] cpl_valid;
  complete_t [NUM_FUS-1:0] cpl;
  logic [XLATE_PORTS-1:0] xlate_valid;
  xlate_t [XLATE_PORTS-1:0] xlate;
  logic flagq_valid;
  scalar_tag_t flagq_stag;
  logic irq_pending;
  logic wake_valid;
  wake_t wake;
  logic [NUM_FUS-1:0] fu_ce_ack;
  logic [NUM_LANES-1:0] lane_ce_ack;
} avc_in_t;

// Every output of avc_vcu for one cycle
typedef struct packed {
  logic disp_ready;
  vcu_tag_t disp_tag;
  logic [NUM_FUS-1:0] wr_grant;
  logic [NUM_FUS-1:0][VL_W-1:0] wr_elem_limit;
  logic ans_valid;
  scalar_tag_t ans_stag;
  logic ans_event_valid;
  answer_t ans_event;
  logic ret_valid;
  retire_t ret;
  logic kill_valid;
  logic [NUM_ENTRIES-1:0] kill_mask;
  logic rel_valid;
  release_t rel;
  logic [NUM_ENTRIES-1:0] chain_live;
  logic [NUM_ENTRIES-1:0][MAX_GROUPS-1:0] chain_groups;
  logic flagq_settled;
  logic irq_accept_valid;
  irq_accept_t irq_accept;
  logic [NUM_FUS-1:0] fu_ce_req;
  logic [NUM_LANES-1:0] lane_ce_req;
  logic [ERR_W-1:0] err_status;
} avc_out_t;

// One translation report of a plan
typedef struct {
  int lo;
  int hi;
  bit fault;
  logic [CAUSE_W-1:0] cause;
  logic [TVAL_W-1:0] tval;
  int gap;
  bit same_cycle;
} avc_xlate_step;

// Far-future cycle for conditions not met yet
localparam int NEVER = 32'h3fff_ffff;

function automatic int max2(int a, int b);
  return a > b ? a : b;
endfunction

function automatic int min2(int a, int b);
  return a < b ? a : b;
endfunction

// Random pick in [lo, hi] for ints
function automatic int urange(int lo, int hi);
  if (hi <= lo) return lo;
  return lo + int'($urandom_range(hi - lo, 0));
endfunction

function automatic bit chance(int pct);
  return int'($urandom_range(99, 0)) < pct;
endfunction

// Scalar tag at or older than the horizon
function automatic bit stag_covered(scalar_tag_t tag, scalar_tag_t horizon);
  return tag == horizon || stag_older(tag, horizon);
endfunction

function automatic scalar_tag_t stag_add(scalar_tag_t tag, int distance);
  return scalar_tag_t'(int'(tag) + distance);
endfunction

// Elements in one group at this EEW
function automatic int elems_per_group(eew_e eew);
  return (VLEN / 8) >> int'(eew);
endfunction

// Tracked groups of a dispatch, numbered group * nf + field
function automatic logic [MAX_GROUPS-1:0] dispatch_groups(dispatch_t d);
  logic [MAX_GROUPS-1:0] mask;
  int elems;
  int nf;
  int first;
  int last;
  mask = '0;
  elems = elems_per_group(d.eew);
  nf = (d.op_class inside {FU_LOAD, FU_STORE}) ? int'(d.nf_m1) + 1 : 1;
  case (d.group_mode)
    GRP_SCALAR: mask[0] = 1'b1;
    GRP_SINGLE: if (int'(d.vstart) < int'(d.evl)) mask[0] = 1'b1;
    default: begin
      if (int'(d.vstart) < int'(d.evl)) begin
        first = int'(d.vstart) / elems;
        last = (int'(d.evl) - 1) / elems;
        for (int g = first; g <= last; g++)
          for (int f = 0; f < nf; f++)
            if (g * nf + f < MAX_GROUPS) mask[g*nf+f] = 1'b1;
      end
    end
  endcase
  return mask;
endfunction

function automatic bit is_memory_class(op_class_e cls);
  return cls inside {FU_LOAD, FU_STORE};
endfunction

// Random fill for idle payloads and reset cycles
`define avc_random_fill(TYPE) \
  function automatic TYPE random_``TYPE(); \
    logic [$bits(TYPE)+31:0] raw; \
    for (int i = 0; i < $bits(TYPE); i += 32) raw[i+:32] = $urandom(); \
    return TYPE'(raw[$bits(TYPE)-1:0]); \
  endfunction

`avc_random_fill(dispatch_t)
`avc_random_fill(write_req_t)
`avc_random_fill(complete_t)
`avc_random_fill(xlate_t)
`avc_random_fill(avc_in_t)
