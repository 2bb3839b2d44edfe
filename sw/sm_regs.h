/* Sulmona-FHE register map, descriptor and completion record layouts. */
#ifndef SM_REGS_H
#define SM_REGS_H

#include <stdint.h>

/* Block identification: multiply engine, rotation engine */
#define SM_ID_VALUE     0x534D0100u
#define SM_ID_VALUE_ROT 0x53520100u

/* Register offsets (bytes) */
#define SM_REG_ID           0x0000u
#define SM_REG_BUILD        0x0004u
#define SM_REG_CTRL         0x0008u
#define SM_REG_STATUS       0x000Cu
#define SM_REG_IRQ_STATUS   0x0010u
#define SM_REG_IRQ_ENABLE   0x0014u
#define SM_REG_ERR_INFO     0x0018u
#define SM_REG_ERR_ADDR_LO  0x0020u
#define SM_REG_ERR_ADDR_HI  0x0024u
#define SM_REG_CMD_BASE_LO  0x0040u
#define SM_REG_CMD_BASE_HI  0x0044u
#define SM_REG_CMD_LOG2SIZE 0x0048u
#define SM_REG_CMD_TAIL     0x004Cu
#define SM_REG_CMD_HEAD     0x0050u
#define SM_REG_CPL_BASE_LO  0x0060u
#define SM_REG_CPL_BASE_HI  0x0064u
#define SM_REG_CPL_LOG2SIZE 0x0068u
#define SM_REG_CPL_HEAD     0x006Cu
#define SM_REG_CPL_TAIL     0x0070u
#define SM_REG_WS_BASE_LO   0x0080u
#define SM_REG_WS_BASE_HI   0x0084u

/* Tables */
#define SM_PSETS          8u
#define SM_PRIME_ENTRIES  32u
#define SM_CONST_WORDS    8192u
#define SM_REG_SET(s)     (0x0100u + 32u * (uint32_t)(s))
#define SM_REG_PRIME(e)   (0x0400u + 32u * (uint32_t)(e))
#define SM_REG_CONST(i)   (0x8000u + 4u * (uint32_t)(i))

/* BUILD */
#define SM_BUILD_BUTTERFLIES_SHIFT 0
#define SM_BUILD_BUTTERFLIES_MASK  0x000000FFu
#define SM_BUILD_LOGN_MAX_SHIFT    8
#define SM_BUILD_LOGN_MAX_MASK     0x00000F00u
#define SM_BUILD_L_MAX_SHIFT       12
#define SM_BUILD_L_MAX_MASK        0x0000F000u
#define SM_BUILD_DATA_BYTES_SHIFT  16
#define SM_BUILD_DATA_BYTES_MASK   0x00FF0000u

/* CTRL: ENABLE is read/write, RESUME and FATAL_CLEAR are write-one and read zero */
#define SM_CTRL_ENABLE      (1u << 0)
#define SM_CTRL_RESUME      (1u << 1)
#define SM_CTRL_FATAL_CLEAR (1u << 2)

/* STATUS */
#define SM_STATUS_ACTIVE  (1u << 0)
#define SM_STATUS_RUNNING (1u << 1)
#define SM_STATUS_HALTED  (1u << 2)
#define SM_STATUS_FATAL   (1u << 3)

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define SM_IRQ_RECORD (1u << 0)
#define SM_IRQ_HALT   (1u << 1)
#define SM_IRQ_FATAL  (1u << 2)
#define SM_IRQ_ALL    0x7u

/* ERR_INFO, also the ERR word of a record */
#define SM_ERR_RESP_SHIFT 0
#define SM_ERR_RESP_MASK  0x00000003u
#define SM_ERR_WRITE      (1u << 4)
#define SM_ERR_VALID      (1u << 8)

/* Ring sizes and indices. Only log2size bits of an index are kept. */
#define SM_LOG2SIZE_MASK     0x0000000Fu
#define SM_CMD_LOG2SIZE_MAX  12u
#define SM_CPL_LOG2SIZE_MIN  1u
#define SM_CPL_LOG2SIZE_MAX  12u
#define SM_INDEX_MASK(log2size) ((1u << (log2size)) - 1u)

/* Base registers keep the address bits the build implements (AXI_ADDR_W, 40 by default). */
#define SM_ADDR_W_DEFAULT 40u

/* Parameter set words */
#define SM_SET_CFG    0x00u
#define SM_SET_T      0x04u
#define SM_SET_BASES  0x08u
#define SM_SET_CONSTS 0x0Cu

#define SM_CFG_LOGN_SHIFT 0
#define SM_CFG_LOGN_MASK  0x0000001Fu
#define SM_CFG_L_SHIFT    8
#define SM_CFG_L_MASK     0x00000F00u
#define SM_CFG_K_SHIFT    12
#define SM_CFG_K_MASK     0x0000F000u
#define SM_CFG_DNUM_SHIFT 16
#define SM_CFG_DNUM_MASK  0x000F0000u
#define SM_CFG_VALID      (1u << 31)
#define SM_CFG_BITS       0x800FFF1Fu

#define SM_T_MASK   0x0003FFFFu
#define SM_T_MIN    2u
#define SM_T_MAX    ((1u << 17) + 1u)

#define SM_BASES_Q_SHIFT 0
#define SM_BASES_Q_MASK  0x0000001Fu
#define SM_BASES_B_SHIFT 8
#define SM_BASES_B_MASK  0x00001F00u
#define SM_BASES_P_SHIFT 16
#define SM_BASES_P_MASK  0x001F0000u
#define SM_BASES_BITS    0x001F1F1Fu

#define SM_CONSTS_MASK 0x00001FFFu

/* Prime table entry words */
#define SM_PRIME_P       0x00u
#define SM_PRIME_MU      0x04u
#define SM_PRIME_PSI     0x08u
#define SM_PRIME_PSI_INV 0x0Cu
#define SM_PRIME_N_INV   0x10u
#define SM_PRIME_P_INV   0x14u
#define SM_PRIME_HALF_P  0x18u

/* Constant RAM directory words of a parameter set */
#define SM_DIR_LIFT      0u
#define SM_DIR_SCALE_A   1u
#define SM_DIR_SCALE_B   2u
#define SM_DIR_PCONV     3u
#define SM_DIR_MODUP(d)  (4u + (uint32_t)(d))

/* Opcodes and completion status */
#define SM_OP_MUL       1u
#define SM_OP_MUL_RELIN 2u
#define SM_OP_ROTATE    3u
#define SM_OP_CONJ      4u
#define SM_OP_GALOIS    5u

#define SM_STATUS_DONE      0u
#define SM_STATUS_AXI_ERROR 1u
#define SM_STATUS_BAD_PARAM 2u

#define SM_RESP_SLVERR 2u
#define SM_RESP_DECERR 3u

/* Command descriptor, 64 bytes, little endian */
#define SM_DESC_BYTES 64u
#define SM_DESC_OP_CODE_MASK 0x000000FFu
#define SM_DESC_OP_SET_SHIFT 8
#define SM_DESC_OP_SET_MASK  0x00000700u
#define SM_DESC_OP(opcode, set) \
  (((uint32_t)(opcode) & SM_DESC_OP_CODE_MASK) | (((uint32_t)(set) << SM_DESC_OP_SET_SHIFT) & SM_DESC_OP_SET_MASK))

struct sm_desc {
  uint32_t op;
  uint32_t tag;
  uint64_t addr_a;
  uint64_t addr_b;
  uint64_t addr_key;
  uint64_t addr_out;
  uint32_t galois; /* rotation engine: ROTATE step (two's complement) or GALOIS g */
  uint32_t reserved[5];
};

/* Completion record, 32 bytes */
#define SM_RECORD_BYTES 32u
#define SM_INFO_INDEX_MASK   0x0000FFFFu
#define SM_INFO_STATUS_SHIFT 16
#define SM_INFO_STATUS_MASK  0x00FF0000u

struct sm_record {
  uint32_t tag;
  uint32_t info;
  uint32_t cycles;
  uint32_t err_lo;
  uint32_t err_hi;
  uint32_t err;
  uint32_t reserved[2];
};

#if defined(__STDC_VERSION__) && __STDC_VERSION__ >= 201112L
_Static_assert(sizeof(struct sm_desc) == SM_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(struct sm_record) == SM_RECORD_BYTES, "record size");
#endif

/* Addresses in a descriptor and the workspace base are 4 KiB aligned */
#define SM_ADDR_ALIGN 4096u

#endif /* SM_REGS_H */
