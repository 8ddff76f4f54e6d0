/* Andradite-VCU register definitions */

#ifndef AVC_REGS_H
#define AVC_REGS_H

#include <stdint.h>

/* CSR numbers updated by a retire record */
#define AVC_CSR_FFLAGS UINT16_C(0x001)
#define AVC_CSR_FRM    UINT16_C(0x002)
#define AVC_CSR_FCSR   UINT16_C(0x003)
#define AVC_CSR_VSTART UINT16_C(0x008)
#define AVC_CSR_VXSAT  UINT16_C(0x009)
#define AVC_CSR_VXRM   UINT16_C(0x00A)
#define AVC_CSR_VCSR   UINT16_C(0x00F)
#define AVC_CSR_VL     UINT16_C(0xC20)
#define AVC_CSR_VTYPE  UINT16_C(0xC21)

/* vcsr fields */
#define AVC_VCSR_VXSAT_SHIFT 0u
#define AVC_VCSR_VXSAT_MASK  UINT32_C(0x1)
#define AVC_VCSR_VXRM_SHIFT  1u
#define AVC_VCSR_VXRM_MASK   UINT32_C(0x6)

/* fcsr fields */
#define AVC_FCSR_FFLAGS_SHIFT 0u
#define AVC_FCSR_FFLAGS_MASK  UINT32_C(0x1F)
#define AVC_FCSR_FRM_SHIFT    5u
#define AVC_FCSR_FRM_MASK     UINT32_C(0xE0)

/* fflags bits */
#define AVC_FFLAGS_NX UINT32_C(0x01)
#define AVC_FFLAGS_UF UINT32_C(0x02)
#define AVC_FFLAGS_OF UINT32_C(0x04)
#define AVC_FFLAGS_DZ UINT32_C(0x08)
#define AVC_FFLAGS_NV UINT32_C(0x10)

/* Trap causes of a translation fault */
#define AVC_CAUSE_LOAD_MISALIGNED  UINT8_C(4)
#define AVC_CAUSE_LOAD_ACCESS      UINT8_C(5)
#define AVC_CAUSE_STORE_MISALIGNED UINT8_C(6)
#define AVC_CAUSE_STORE_ACCESS     UINT8_C(7)
#define AVC_CAUSE_LOAD_PAGE        UINT8_C(13)
#define AVC_CAUSE_STORE_PAGE       UINT8_C(15)

/* Answer event kinds */
#define AVC_ANS_NONE UINT8_C(0)
#define AVC_ANS_TRAP UINT8_C(1)
#define AVC_ANS_TRIM UINT8_C(2)

/* Retire outcomes */
#define AVC_RET_COMPLETE    UINT8_C(0)
#define AVC_RET_TRAPPED     UINT8_C(1)
#define AVC_RET_TRIMMED     UINT8_C(2)
#define AVC_RET_INTERRUPTED UINT8_C(3)

/* Error status bit positions */
#define AVC_ERR_REPORT_FREE    0u
#define AVC_ERR_DUP_COMPLETE   1u
#define AVC_ERR_XLATE_RANGE    2u
#define AVC_ERR_FLUSH_RESOLVED 3u
#define AVC_ERR_REDUCE_VSTART  4u
#define AVC_ERR_CE_HANDSHAKE   5u
#define AVC_ERR_GROUP_RANGE    6u
#define AVC_ERR_XLATE_FREE     7u
#define AVC_ERR_SEGMENT_RANGE  8u
#define AVC_ERR_WRITE_DONE     9u
#define AVC_ERR_WIDTH          10u

/* Memory address unit error status bit positions */
#define AVC_MAU_ERR_TLB_ID        0u
#define AVC_MAU_ERR_OPERAND       1u
#define AVC_MAU_ERR_INSTR_FIELDS  2u
#define AVC_MAU_ERR_MEM_HANDSHAKE 3u
#define AVC_MAU_ERR_WIDTH         4u

/* Lane issue and chaining scoreboard error status bit positions */
#define AVC_ISSUE_ERR_CPL_FREE     0u
#define AVC_ISSUE_ERR_CPL_REG      1u
#define AVC_ISSUE_ERR_SHAPE        2u
#define AVC_ISSUE_ERR_REPLACE      3u
#define AVC_ISSUE_ERR_JOB_OVERFLOW 4u
#define AVC_ISSUE_ERR_WIDTH        5u

#endif /* AVC_REGS_H */
