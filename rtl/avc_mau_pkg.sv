// Memory address unit shared types

package avc_mau_pkg;

  import avc_pkg::*;

  // Sizes
  localparam int VA_W = 64;
  localparam int PA_W = 56;
  localparam int PAGE_W = 12;
  localparam int VPN_W = VA_W - PAGE_W;
  localparam int PPN_W = PA_W - PAGE_W;
  localparam int BLOCK_BYTES = 32;
  localparam int BLOCK_W = $clog2(BLOCK_BYTES);
  // The formal build reduces these three by define; every other build takes the defaults.
`ifdef AVC_MAU_NUM_RECORDS
  localparam int NUM_RECORDS = `AVC_MAU_NUM_RECORDS;
`else
  localparam int NUM_RECORDS = 8;
`endif
`ifdef AVC_MAU_NUM_LOOKUPS
  localparam int NUM_LOOKUPS = `AVC_MAU_NUM_LOOKUPS;
`else
  localparam int NUM_LOOKUPS = 8;
`endif
`ifdef AVC_MAU_PIECE_DEPTH
  localparam int PIECE_DEPTH = `AVC_MAU_PIECE_DEPTH;
`else
  localparam int PIECE_DEPTH = 16;
`endif

  // Derived widths
  localparam int REC_W = $clog2(NUM_RECORDS);
  localparam int LOOKUP_W = $clog2(NUM_LOOKUPS);
  localparam int PIECE_W = $clog2(PIECE_DEPTH);
  localparam int BLOCK_ADDR_W = VA_W - BLOCK_W;

  // Sticky error status bits
  typedef enum int unsigned {
    MERR_TLB_ID        = 0,
    MERR_OPERAND       = 1,
    MERR_INSTR_FIELDS  = 2,
    MERR_MEM_HANDSHAKE = 3
  } mau_err_bit_e;
  localparam int MAU_ERR_W = 4;

  typedef logic [VA_W-1:0] vaddr_t;
  typedef logic [REC_W-1:0] rec_idx_t;
  typedef logic [LOOKUP_W-1:0] lookup_id_t;
  typedef logic [PIECE_W-1:0] piece_idx_t;

  // Memory instruction from the issue side
  typedef struct packed {
    vcu_tag_t tag;
    logic store;
    mem_mode_e mem_mode;
    logic [FIELD_W-1:0] nf_m1;
    eew_e eew;
    eew_e idx_eew;
    logic [VL_W-1:0] evl;
    logic [VSTART_W-1:0] vstart;
    logic masked;
    vaddr_t base;
    vaddr_t stride;
  } mau_instr_t;

  // Operand beat: the mask register or one index register group
  typedef struct packed {
    vcu_tag_t tag;
    logic [VLEN-1:0] data;
  } mau_operand_t;

  // Page lookup request
  typedef struct packed {
    lookup_id_t id;
    logic [VPN_W-1:0] vpn;
    logic store;
  } tlb_req_t;

  // Page lookup answer; access low with fault high is a page fault
  typedef struct packed {
    lookup_id_t id;
    logic [PPN_W-1:0] ppn;
    logic fault;
    logic access;
  } tlb_rsp_t;

  // Physical access of one piece
  typedef struct packed {
    logic store;
    logic [PA_W-1:0] paddr;
    logic [BLOCK_BYTES-1:0] bytes;
    vcu_tag_t tag;
    rec_idx_t rec;
    logic [ELEM_W-1:0] elem;
    logic [FIELD_W-1:0] field;
    logic last;
  } mem_access_t;

  // Instruction record as written at intake
  // start is the address of element vstart (field 0); for indexed accesses it is the base.
  typedef struct packed {
    vcu_tag_t tag;
    logic store;
    mem_mode_e mem_mode;
    logic [FIELD_W-1:0] nf_m1;
    eew_e eew;
    eew_e idx_eew;
    logic [VL_W-1:0] evl;
    logic [VSTART_W-1:0] vstart;
    logic masked;
    vaddr_t start;
    vaddr_t stride;
  } mau_record_t;

  // Per-record state that every unit reads
  typedef struct packed {
    logic valid;
    logic dead;
    logic retired;
    logic walk_done;
    logic stop_valid;
    logic [VL_W-1:0] stop;
    logic [VL_W-1:0] release_limit;
    logic report_cut;
  } rec_state_t;

  // One piece: the active bytes of one instruction in one aligned 32-byte block
  // The piece completes elements [elem_lo, elem_hi] when completes is set; chain says that
  // elem_lo began in an earlier piece, which must be known before elem_lo is reported.
  // fault_elem is the lowest active element with a byte in the piece and fault_vaddr the
  // address of its first byte, for the fault and its tval.
  typedef struct packed {
    rec_idx_t rec;
    logic store;
    logic [BLOCK_ADDR_W-1:0] block;
    logic [BLOCK_BYTES-1:0] bytes;
    logic lookup;
    logic misaligned;
    logic completes;
    logic chain;
    logic [ELEM_W-1:0] elem_lo;
    logic [ELEM_W-1:0] elem_hi;
    logic [ELEM_W-1:0] fault_elem;
    vaddr_t fault_vaddr;
    logic [FIELD_W-1:0] field;
    logic last;
  } piece_t;

  // Answer held in a lookup slot
  typedef struct packed {
    logic done;
    logic fault;
    logic access;
    logic [PPN_W-1:0] ppn;
  } slot_state_t;

  // Trap cause of a translation fault for the access type
  function automatic logic [CAUSE_W-1:0] fault_cause(logic store, logic access);
    if (access) return store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
    return store ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
  endfunction

  // Misaligned cause for the access type
  function automatic logic [CAUSE_W-1:0] misaligned_cause(logic store);
    return store ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
  endfunction

endpackage
