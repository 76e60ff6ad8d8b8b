/* Snooker-FHE registers, descriptor, completion record and memory objects */
#ifndef SNK_REGS_H
#define SNK_REGS_H

/* Identification */
#define SNK_ID_VALUE 0x534E4B46u
#define SNK_VERSION_VALUE 0x00010000u

/* Register offsets */
#define SNK_REG_ID 0x000u
#define SNK_REG_VERSION 0x004u
#define SNK_REG_BUILD0 0x008u
#define SNK_REG_BUILD1 0x00Cu
#define SNK_REG_CTRL 0x010u
#define SNK_REG_STATUS 0x014u
#define SNK_REG_RING_BASE_LO 0x020u
#define SNK_REG_RING_BASE_HI 0x024u
#define SNK_REG_RING_SIZE 0x028u
#define SNK_REG_RING_HEAD 0x02Cu
#define SNK_REG_RING_TAIL 0x030u
#define SNK_REG_CPL_INDEX 0x034u
#define SNK_REG_CPL_BASE_LO 0x038u
#define SNK_REG_CPL_BASE_HI 0x03Cu
#define SNK_REG_IRQ_ENABLE 0x040u
#define SNK_REG_IRQ_STATUS 0x044u

/* Performance counters, low word; the high word is at +4 */
#define SNK_REG_PERF_CYCLES 0x100u
#define SNK_REG_PERF_RD_BEATS 0x108u
#define SNK_REG_PERF_NTT_OFF 0x110u
#define SNK_REG_PERF_BCONV_OFF 0x118u
#define SNK_REG_PERF_LANES_OFF 0x120u
#define SNK_REG_PERF_DMA_OFF 0x128u
#define SNK_REG_PERF_DEAD_BANKS 0x130u
#define SNK_REG_PERF_AWAKE_BANKS 0x138u
#define SNK_PERF_COUNTERS 8u
#define SNK_PERF_HI 4u

/* Reset values that differ from zero */
#define SNK_RING_SIZE_RESET 16u
#define SNK_STATUS_RESET 0x8u
#define SNK_RING_SIZE_MIN 2u
#define SNK_RING_SIZE_MAX 32768u

/* BUILD0 and BUILD1 fields */
#define SNK_BUILD0_LANES_SHIFT 0u
#define SNK_BUILD0_LANES_MASK 0x000000FFu
#define SNK_BUILD0_BANKS_SHIFT 8u
#define SNK_BUILD0_BANKS_MASK 0x0000FF00u
#define SNK_BUILD0_MAX_LOG_N_SHIFT 16u
#define SNK_BUILD0_MAX_LOG_N_MASK 0x00FF0000u
#define SNK_BUILD0_MAX_LIMBS_SHIFT 24u
#define SNK_BUILD0_MAX_LIMBS_MASK 0xFF000000u
#define SNK_BUILD1_BANK_ROWS_SHIFT 0u
#define SNK_BUILD1_BANK_ROWS_MASK 0x0000FFFFu
#define SNK_BUILD1_QUEUE_DEPTH_SHIFT 16u
#define SNK_BUILD1_QUEUE_DEPTH_MASK 0x00FF0000u

/* CTRL bits */
#define SNK_CTRL_ENABLE 0x1u
#define SNK_CTRL_ABORT 0x2u
#define SNK_CTRL_CLEAR_ERROR 0x4u
#define SNK_CTRL_PERF_CLEAR 0x8u

/* STATUS fields */
#define SNK_STATUS_BUSY 0x1u
#define SNK_STATUS_RUNNING 0x2u
#define SNK_STATUS_HALTED 0x4u
#define SNK_STATUS_QUIESCENT 0x8u
#define SNK_STATUS_QUEUE_LEVEL_SHIFT 8u
#define SNK_STATUS_QUEUE_LEVEL_MASK 0x00001F00u
#define SNK_STATUS_ERROR_SHIFT 16u
#define SNK_STATUS_ERROR_MASK 0x000F0000u

/* Base registers keep address bits [31:6] low and [39:32] high */
#define SNK_BASE_LO_MASK 0xFFFFFFC0u
#define SNK_BASE_HI_MASK 0x000000FFu

/* IRQ_ENABLE and IRQ_STATUS bits */
#define SNK_IRQ_DONE 0x1u
#define SNK_IRQ_ERROR 0x2u

/* Completion codes */
#define SNK_ERR_NONE 0u
#define SNK_ERR_DESC 1u
#define SNK_ERR_ALIGN 2u
#define SNK_ERR_CAPACITY 3u
#define SNK_ERR_LEVEL 4u
#define SNK_ERR_KEYDIR 5u
#define SNK_ERR_AXI_RD 6u
#define SNK_ERR_AXI_WR 7u
#define SNK_ERR_ABORT 8u
#define SNK_ERR_CANCELLED 9u
#define SNK_ERR_INTERNAL 10u

/* Sizes */
#define SNK_BEAT_BYTES 64u
#define SNK_DESC_BYTES 64u
#define SNK_RECORD_BYTES 64u
#define SNK_HEADER_BYTES 64u
#define SNK_ADDR_BYTES 5u
#define SNK_JOB_QUEUE_DEPTH 16u
#define SNK_COEFF_BITS 36u

/* Descriptor opcodes and flags */
#define SNK_OP_CONV 0x01u
#define SNK_OP_ROTSUM 0x02u
#define SNK_OP_MUL 0x03u
#define SNK_FLAG_IRQ 0x01u
#define SNK_FLAG_DEPTHWISE 0x02u
#define SNK_FLAG_RESCALE 0x04u

/* Descriptor byte offsets; addresses are 5 bytes, least significant first */
#define SNK_DESC_OPCODE 0u
#define SNK_DESC_FLAGS 1u
#define SNK_DESC_RESERVED0 2u /* u16, 0 */
#define SNK_DESC_TAG 4u
#define SNK_DESC_WS_SIZE 24u
#define SNK_DESC_CTX 28u
#define SNK_DESC_KEYDIR 33u
#define SNK_DESC_CT_IN 38u
#define SNK_DESC_CT_OUT 43u
#define SNK_DESC_WEIGHT 48u
#define SNK_DESC_CT_B 48u /* MUL: input B in the weight field */
#define SNK_DESC_WS_ADDR 53u
#define SNK_DESC_MASK 58u
#define SNK_DESC_RESERVED2 63u /* u8, 0 */

/* CONV geometry, u16 unless noted */
#define SNK_DESC_CONV_HEIGHT 8u
#define SNK_DESC_CONV_WIDTH 10u
#define SNK_DESC_CONV_CHANNELS_IN 12u
#define SNK_DESC_CONV_CHANNELS_OUT 14u
#define SNK_DESC_CONV_GAP 16u
#define SNK_DESC_CONV_KERNEL 18u /* u8 */
#define SNK_DESC_CONV_STRIDE 19u /* u8 */
#define SNK_DESC_RESERVED1 20u /* u32, 0 */
#define SNK_CONV_GAP_MAX 128u

/* ROTSUM geometry */
#define SNK_DESC_ROTSUM_ROTATIONS 8u  /* u16 */
#define SNK_DESC_ROTSUM_OUTPUTS 10u   /* u16 */
#define SNK_DESC_ROTSUM_OUT_STRIDE 12u /* u32 */
#define SNK_DESC_ROTSUM_W_STRIDE 16u   /* u32 */
#define SNK_ROTSUM_MAX_ROTATIONS 64u
#define SNK_ROTSUM_MAX_OUTPUTS 64u

/* MUL geometry: bytes 8 to 23 reserved, 0 */

/* Completion record byte offsets */
#define SNK_REC_TAG 0u     /* u32 */
#define SNK_REC_STATUS 4u  /* u8 */
#define SNK_REC_LEVEL 5u   /* u8 */
#define SNK_REC_VALID 6u   /* u8, always 1 */
#define SNK_REC_RESERVED0 7u /* u8, 0 */
#define SNK_REC_SCALE 8u   /* u64, Q16.32 in bits [47:0] */
#define SNK_REC_CYCLES 16u /* u32 */
#define SNK_REC_INDEX 20u  /* u16 */
#define SNK_REC_RESERVED1 22u /* 0 to the end of the record */

/* Ciphertext header */
#define SNK_CT_LOG_N 0u /* u8 */
#define SNK_CT_LEVEL 1u /* u8 */
#define SNK_CT_FLAGS 2u /* u16 */
#define SNK_CT_SCALE 8u /* u64 */

/* Plaintext header */
#define SNK_PT_LOG_N 0u   /* u8 */
#define SNK_PT_Q_LIMBS 1u /* u8 */
#define SNK_PT_P_LIMBS 2u /* u8 */
#define SNK_PT_SCALE 8u   /* u64 */

/* Rotation key header */
#define SNK_KEY_GALOIS 0u  /* u32 */
#define SNK_KEY_DNUM 4u    /* u8 */
#define SNK_KEY_TOP 5u     /* u8 */
#define SNK_KEY_SPECIAL 6u /* u8 */
#define SNK_KEY_FLAGS 7u   /* u8 */
#define SNK_KEY_FLAG_RELIN 0x01u

/* Key directory entry */
#define SNK_KEYDIR_ENTRY_BYTES 16u
#define SNK_KEYDIR_GALOIS 0u /* u32 */
#define SNK_KEYDIR_FLAGS 4u  /* u32 */
#define SNK_KEYDIR_FLAG_RELIN 0x01u
#define SNK_KEYDIR_KEY 8u    /* u64 */

/* Context header and sections */
#define SNK_CTX_LOG_N 0u   /* u8 */
#define SNK_CTX_TOP 1u     /* u8 */
#define SNK_CTX_SPECIAL 2u /* u8 */
#define SNK_CTX_DNUM 3u    /* u8 */
#define SNK_CTX_ALPHA 4u   /* u8 */
#define SNK_CTX_PRIME_BYTES 64u
#define SNK_CTX_PRIME_Q 0u
#define SNK_CTX_PRIME_MU 8u
#define SNK_CTX_PRIME_PSI 16u
#define SNK_CTX_PRIME_PSI_INV 24u
#define SNK_CTX_PRIME_N_INV 32u
#define SNK_CTX_PRIME_LOG2_Q 40u
#define SNK_CTX_LEVEL_ENTRY_BYTES 32u
#define SNK_CTX_LEVEL_DIGIT_INV 0u
#define SNK_CTX_LEVEL_P_MOD 8u
#define SNK_CTX_LEVEL_P_INV 16u
#define SNK_CTX_LEVEL_QL_INV 24u
#define SNK_CTX_CONV_ENTRY_BYTES 16u
#define SNK_CTX_CONV_ADDR 0u  /* u64 */
#define SNK_CTX_CONV_WORDS 8u /* u32 */
#define SNK_CONV_TABLE_PAD_WORDS 128u

/* Section offsets of a context; every section starts on a beat */
#define SNK_ALIGN64(bytes) ((((bytes) + 63u) / 64u) * 64u)
#define SNK_CTX_PRIMES_OFFSET 64u
#define SNK_CTX_LEVELS_OFFSET(top, special) \
  (SNK_CTX_PRIMES_OFFSET + SNK_CTX_PRIME_BYTES * ((top) + 1u + (special)))
#define SNK_CTX_CONV_DIR_OFFSET(top, special)  \
  (SNK_CTX_LEVELS_OFFSET(top, special) +       \
   SNK_ALIGN64(SNK_CTX_LEVEL_ENTRY_BYTES * ((top) + 1u) * ((top) + 1u + (special))))

/* Limb size in bytes for log2 N */
#define SNK_LIMB_BYTES(log_n) ((1u << (log_n)) * 9u / 2u)

#endif
