// Andradite-VCU shared types

package avc_pkg;

  // Sizes
  localparam int VLEN = 256;
  localparam int NUM_ENTRIES = 16;
  localparam int MAX_GROUPS = 8;
  localparam int MAX_ELEMS = 256;
  localparam int NUM_FUS = 5;
  localparam int NUM_LANES = 4;
  localparam int XLATE_PORTS = 2;
  localparam int KILL_DRAIN = 4;
  localparam int SCALAR_TAG_W = 7;
  localparam int CE_HOLD_OFF = 16;

  // Derived widths, sized for the full configuration
  localparam int TAG_W = $clog2(NUM_ENTRIES);
  localparam int ELEM_W = $clog2(MAX_ELEMS);
  localparam int VL_W = ELEM_W + 1;
  localparam int VSTART_W = ELEM_W;
  localparam int GROUP_W = $clog2(MAX_GROUPS);
  localparam int FIELD_W = 3;
  localparam int FFLAGS_W = 5;
  localparam int CAUSE_W = 6;
  localparam int TVAL_W = 64;
  localparam int LANE_BITS = VLEN / NUM_LANES;
  localparam int VLEN_BYTES_LOG2 = $clog2(VLEN / 8);

  // Functional units; an op class issues to the unit of the same index
  typedef enum logic [2:0] {
    FU_LOAD  = 3'd0,
    FU_STORE = 3'd1,
    FU_MAC   = 3'd2,
    FU_ALU   = 3'd3,
    FU_PERM  = 3'd4
  } op_class_e;

  // Memory addressing modes
  typedef enum logic [2:0] {
    MEM_UNIT    = 3'd0,
    MEM_STRIDED = 3'd1,
    MEM_INDEXED = 3'd2,
    MEM_FOF     = 3'd3,
    MEM_WHOLE   = 3'd4,
    MEM_MASK    = 3'd5
  } mem_mode_e;

  // Element widths as log2(EEW / 8)
  typedef enum logic [1:0] {
    EEW_8  = 2'd0,
    EEW_16 = 2'd1,
    EEW_32 = 2'd2,
    EEW_64 = 2'd3
  } eew_e;

  // How dispatch derives the group range
  typedef enum logic [1:0] {
    GRP_RANGE  = 2'd0,
    GRP_SINGLE = 2'd1,
    GRP_SCALAR = 2'd2
  } group_mode_e;

  // Answer events beside the cannot-trap horizon
  typedef enum logic [1:0] {
    ANS_NONE = 2'd0,
    ANS_TRAP = 2'd1,
    ANS_TRIM = 2'd2,
    ANS_INTR = 2'd3
  } answer_kind_e;

  // Retire outcomes
  typedef enum logic [1:0] {
    RET_COMPLETE    = 2'd0,
    RET_TRAPPED     = 2'd1,
    RET_TRIMMED     = 2'd2,
    RET_INTERRUPTED = 2'd3
  } retire_outcome_e;

  // Exception codes a translation report may carry
  localparam logic [CAUSE_W-1:0] CAUSE_LOAD_MISALIGNED = 6'd4;
  localparam logic [CAUSE_W-1:0] CAUSE_LOAD_ACCESS = 6'd5;
  localparam logic [CAUSE_W-1:0] CAUSE_STORE_MISALIGNED = 6'd6;
  localparam logic [CAUSE_W-1:0] CAUSE_STORE_ACCESS = 6'd7;
  localparam logic [CAUSE_W-1:0] CAUSE_LOAD_PAGE = 6'd13;
  localparam logic [CAUSE_W-1:0] CAUSE_STORE_PAGE = 6'd15;

  // Sticky error status bits
  typedef enum int unsigned {
    ERR_REPORT_FREE    = 0,
    ERR_DUP_COMPLETE   = 1,
    ERR_XLATE_RANGE    = 2,
    ERR_FLUSH_RESOLVED = 3,
    ERR_REDUCE_VSTART  = 4,
    ERR_CE_HANDSHAKE   = 5,
    ERR_GROUP_RANGE    = 6,
    ERR_XLATE_FREE     = 7,
    ERR_SEGMENT_RANGE  = 8,
    ERR_WRITE_DONE     = 9
  } err_bit_e;
  localparam int ERR_W = 10;

  typedef logic [SCALAR_TAG_W-1:0] scalar_tag_t;
  typedef logic [TAG_W-1:0] vcu_tag_t;

  // Dispatch payload from the scalar core
  typedef struct packed {
    scalar_tag_t stag;
    op_class_e op_class;
    mem_mode_e mem_mode;
    logic [FIELD_W-1:0] nf_m1;
    eew_e eew;
    eew_e src_eew;
    eew_e idx_eew;
    logic [VL_W-1:0] vl;
    logic [VL_W-1:0] evl;
    logic [VSTART_W-1:0] vstart;
    group_mode_e group_mode;
    logic no_stop;
    logic flag_fp;
    logic flag_sat;
    logic chain_valid;
    vcu_tag_t chain_tag;
  } dispatch_t;

  // Decoded entry as held in the op table
  typedef struct packed {
    scalar_tag_t stag;
    op_class_e op_class;
    mem_mode_e mem_mode;
    logic [FIELD_W-1:0] nf_m1;
    eew_e eew;
    logic [VL_W-1:0] vl;
    logic [VL_W-1:0] evl;
    logic [VSTART_W-1:0] vstart;
    logic [MAX_GROUPS-1:0] group_mask;
    logic [MAX_GROUPS-1:0] elem_group_mask;
    logic [NUM_LANES-1:0] lane_mask;
    logic no_stop;
    logic flag_fp;
    logic flag_sat;
    logic chain_valid;
    vcu_tag_t chain_tag;
  } entry_t;

  // Write request from a functional unit
  typedef struct packed {
    vcu_tag_t tag;
    logic [GROUP_W-1:0] group;
    logic [FIELD_W-1:0] field;
  } write_req_t;

  // Completion report from a functional unit
  typedef struct packed {
    vcu_tag_t tag;
    logic [GROUP_W-1:0] group;
    logic [FIELD_W-1:0] field;
    logic [FFLAGS_W-1:0] fflags;
    logic vxsat;
  } complete_t;

  // Translation report from the load-store unit
  typedef struct packed {
    vcu_tag_t tag;
    logic fault;
    logic [ELEM_W-1:0] lo;
    logic [ELEM_W-1:0] hi;
    logic [CAUSE_W-1:0] cause;
    logic [TVAL_W-1:0] tval;
  } xlate_t;

  // Answer event for the instruction just past the horizon
  typedef struct packed {
    answer_kind_e kind;
    scalar_tag_t stag;
    vcu_tag_t tag;
    logic [CAUSE_W-1:0] cause;
    logic [TVAL_W-1:0] tval;
    logic [VSTART_W-1:0] vstart;
    logic [VL_W-1:0] vl;
  } answer_t;

  // Retire record for the scalar core
  typedef struct packed {
    scalar_tag_t stag;
    vcu_tag_t tag;
    retire_outcome_e outcome;
    logic [VSTART_W-1:0] vstart;
    logic [VL_W-1:0] vl;
    logic [FFLAGS_W-1:0] fflags;
    logic vxsat;
  } retire_t;

  // Store release limit
  typedef struct packed {
    vcu_tag_t tag;
    logic [VL_W-1:0] limit;
  } release_t;

  // Wake hint from scalar decode
  typedef struct packed {
    op_class_e op_class;
    logic [NUM_LANES-1:0] lanes;
  } wake_t;

  // Interrupt acceptance
  typedef struct packed {
    scalar_tag_t stag;
    vcu_tag_t tag;
    logic after;
    logic idle;
    logic [VSTART_W-1:0] vstart;
  } irq_accept_t;

  // Scalar tag age: a is strictly older than b
  function automatic logic stag_older(scalar_tag_t a, scalar_tag_t b);
    return (a[SCALAR_TAG_W-2:0] < b[SCALAR_TAG_W-2:0]) ^ (a[SCALAR_TAG_W-1] != b[SCALAR_TAG_W-1]);
  endfunction

  // Decode the flat group g * nf + field of a report
  // Every segment shape is decoded from the report alone, and the entry's shape only selects
  // among them, so the multiply stays off the path from the report port. The result is as wide
  // as the full MAX_GROUPS, and a unit built with fewer groups keeps the low bits.
  function automatic logic [MAX_GROUPS-1:0] flat_decode(
      logic [GROUP_W-1:0] group, logic [FIELD_W-1:0] field, logic [FIELD_W-1:0] nf_m1);
    logic [MAX_GROUPS-1:0] shapes[2**FIELD_W];
    for (int shape = 0; shape < 2 ** FIELD_W; shape++) begin
      for (int flat = 0; flat < MAX_GROUPS; flat++) begin
        shapes[shape][flat] = (int'(group) * (shape + 1) + int'(field)) == flat;
      end
    end
    return shapes[nf_m1];
  endfunction

endpackage
