// Memory address unit top level

module avc_mau
  import avc_pkg::NUM_ENTRIES;
  import avc_pkg::XLATE_PORTS;
  import avc_pkg::vcu_tag_t;
  import avc_pkg::xlate_t;
  import avc_pkg::answer_t;
  import avc_pkg::irq_accept_t;
  import avc_pkg::release_t;
  import avc_pkg::retire_t;
  import avc_mau_pkg::MAU_ERR_W;
  import avc_mau_pkg::mau_instr_t;
  import avc_mau_pkg::mau_operand_t;
  import avc_mau_pkg::tlb_req_t;
  import avc_mau_pkg::tlb_rsp_t;
  import avc_mau_pkg::mem_access_t;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Instructions
    input  logic       i_instr_valid,
    input  mau_instr_t i_instr,
    output logic       o_instr_ready,

    // Mask and index beats
    input  logic         i_opnd_valid,
    input  mau_operand_t i_opnd,
    output logic         o_opnd_ready,

    // Page lookups
    output logic     o_tlb_req_valid,
    output tlb_req_t o_tlb_req,
    input  logic     i_tlb_req_ready,
    input  logic     i_tlb_rsp_valid,
    input  tlb_rsp_t i_tlb_rsp,

    // Translation reports to the VCU
    output logic   [XLATE_PORTS-1:0] o_xlate_valid,
    output xlate_t [XLATE_PORTS-1:0] o_xlate,

    // VCU notices
    input logic                   i_kill_valid,
    input logic [NUM_ENTRIES-1:0] i_kill_mask,
    input logic                   i_ans_event_valid,
    input answer_t                i_ans_event,
    input logic                   i_irq_accept_valid,
    input irq_accept_t            i_irq_accept,
    input logic                   i_rel_valid,
    input release_t               i_rel,
    input logic                   i_ret_valid,
    input retire_t                i_ret,

    // Memory accesses
    output logic        o_mem_valid,
    output mem_access_t o_mem,
    input  logic        i_mem_ready,

    // Protocol errors
    output logic [MAU_ERR_W-1:0] o_err_status
);

endmodule
