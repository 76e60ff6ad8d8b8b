// Register offsets and fields for the testbench, taken from the software header

#include <string.h>

// Verilator builds these files as C++, and DPI needs C linkage
#ifdef __cplusplus
extern "C" {
#endif

#include "snk_regs.h"

struct named_value {
  const char *name;
  unsigned value;
};

struct named_field {
  const char *name;
  unsigned mask;
};

static const struct named_value registers[] = {
    {"ID", SNK_REG_ID},
    {"VERSION", SNK_REG_VERSION},
    {"BUILD0", SNK_REG_BUILD0},
    {"BUILD1", SNK_REG_BUILD1},
    {"CTRL", SNK_REG_CTRL},
    {"STATUS", SNK_REG_STATUS},
    {"RING_BASE_LO", SNK_REG_RING_BASE_LO},
    {"RING_BASE_HI", SNK_REG_RING_BASE_HI},
    {"RING_SIZE", SNK_REG_RING_SIZE},
    {"RING_HEAD", SNK_REG_RING_HEAD},
    {"RING_TAIL", SNK_REG_RING_TAIL},
    {"CPL_INDEX", SNK_REG_CPL_INDEX},
    {"CPL_BASE_LO", SNK_REG_CPL_BASE_LO},
    {"CPL_BASE_HI", SNK_REG_CPL_BASE_HI},
    {"IRQ_ENABLE", SNK_REG_IRQ_ENABLE},
    {"IRQ_STATUS", SNK_REG_IRQ_STATUS},
    {"PERF_CYCLES", SNK_REG_PERF_CYCLES},
    {"PERF_RD_BEATS", SNK_REG_PERF_RD_BEATS},
    {"PERF_NTT_OFF", SNK_REG_PERF_NTT_OFF},
    {"PERF_BCONV_OFF", SNK_REG_PERF_BCONV_OFF},
    {"PERF_LANES_OFF", SNK_REG_PERF_LANES_OFF},
    {"PERF_DMA_OFF", SNK_REG_PERF_DMA_OFF},
    {"PERF_DEAD_BANKS", SNK_REG_PERF_DEAD_BANKS},
    {"PERF_AWAKE_BANKS", SNK_REG_PERF_AWAKE_BANKS},
};

static const struct named_field fields[] = {
    {"BUILD0.LANES", SNK_BUILD0_LANES_MASK},
    {"BUILD0.BANKS", SNK_BUILD0_BANKS_MASK},
    {"BUILD0.MAX_LOG_N", SNK_BUILD0_MAX_LOG_N_MASK},
    {"BUILD0.MAX_LIMBS", SNK_BUILD0_MAX_LIMBS_MASK},
    {"BUILD1.BANK_ROWS", SNK_BUILD1_BANK_ROWS_MASK},
    {"BUILD1.QUEUE_DEPTH", SNK_BUILD1_QUEUE_DEPTH_MASK},
    {"CTRL.ENABLE", SNK_CTRL_ENABLE},
    {"CTRL.ABORT", SNK_CTRL_ABORT},
    {"CTRL.CLEAR_ERROR", SNK_CTRL_CLEAR_ERROR},
    {"CTRL.PERF_CLEAR", SNK_CTRL_PERF_CLEAR},
    {"STATUS.BUSY", SNK_STATUS_BUSY},
    {"STATUS.RUNNING", SNK_STATUS_RUNNING},
    {"STATUS.HALTED", SNK_STATUS_HALTED},
    {"STATUS.QUIESCENT", SNK_STATUS_QUIESCENT},
    {"STATUS.QUEUE_LEVEL", SNK_STATUS_QUEUE_LEVEL_MASK},
    {"STATUS.ERROR", SNK_STATUS_ERROR_MASK},
    {"BASE.LO", SNK_BASE_LO_MASK},
    {"BASE.HI", SNK_BASE_HI_MASK},
    {"IRQ.DONE", SNK_IRQ_DONE},
    {"IRQ.ERROR", SNK_IRQ_ERROR},
};

static const struct named_value constants[] = {
    {"ID_VALUE", SNK_ID_VALUE},
    {"VERSION_VALUE", SNK_VERSION_VALUE},
    {"RING_SIZE_RESET", SNK_RING_SIZE_RESET},
    {"RING_SIZE_MIN", SNK_RING_SIZE_MIN},
    {"RING_SIZE_MAX", SNK_RING_SIZE_MAX},
    {"PERF_COUNTERS", SNK_PERF_COUNTERS},
    {"PERF_HI", SNK_PERF_HI},
    {"JOB_QUEUE_DEPTH", SNK_JOB_QUEUE_DEPTH},
    {"DESC_BYTES", SNK_DESC_BYTES},
    {"RECORD_BYTES", SNK_RECORD_BYTES},
    {"HEADER_BYTES", SNK_HEADER_BYTES},
    {"OP_CONV", SNK_OP_CONV},
    {"OP_ROTSUM", SNK_OP_ROTSUM},
    {"OP_MUL", SNK_OP_MUL},
    {"FLAG_IRQ", SNK_FLAG_IRQ},
    {"FLAG_DEPTHWISE", SNK_FLAG_DEPTHWISE},
    {"FLAG_RESCALE", SNK_FLAG_RESCALE},
    {"ROTSUM_MAX_ROTATIONS", SNK_ROTSUM_MAX_ROTATIONS},
    {"ROTSUM_MAX_OUTPUTS", SNK_ROTSUM_MAX_OUTPUTS},
    {"CONV_GAP_MAX", SNK_CONV_GAP_MAX},
    {"DESC_OPCODE", SNK_DESC_OPCODE},
    {"DESC_FLAGS", SNK_DESC_FLAGS},
    {"DESC_TAG", SNK_DESC_TAG},
    {"DESC_WS_SIZE", SNK_DESC_WS_SIZE},
    {"DESC_CTX", SNK_DESC_CTX},
    {"DESC_KEYDIR", SNK_DESC_KEYDIR},
    {"DESC_CT_IN", SNK_DESC_CT_IN},
    {"DESC_CT_B", SNK_DESC_CT_B},
    {"DESC_CT_OUT", SNK_DESC_CT_OUT},
    {"DESC_WEIGHT", SNK_DESC_WEIGHT},
    {"DESC_WS_ADDR", SNK_DESC_WS_ADDR},
    {"DESC_MASK", SNK_DESC_MASK},
    {"DESC_CONV_HEIGHT", SNK_DESC_CONV_HEIGHT},
    {"DESC_CONV_WIDTH", SNK_DESC_CONV_WIDTH},
    {"DESC_CONV_CHANNELS_IN", SNK_DESC_CONV_CHANNELS_IN},
    {"DESC_CONV_CHANNELS_OUT", SNK_DESC_CONV_CHANNELS_OUT},
    {"DESC_CONV_GAP", SNK_DESC_CONV_GAP},
    {"DESC_CONV_KERNEL", SNK_DESC_CONV_KERNEL},
    {"DESC_CONV_STRIDE", SNK_DESC_CONV_STRIDE},
    {"DESC_ROTSUM_ROTATIONS", SNK_DESC_ROTSUM_ROTATIONS},
    {"DESC_ROTSUM_OUTPUTS", SNK_DESC_ROTSUM_OUTPUTS},
    {"DESC_ROTSUM_OUT_STRIDE", SNK_DESC_ROTSUM_OUT_STRIDE},
    {"DESC_ROTSUM_W_STRIDE", SNK_DESC_ROTSUM_W_STRIDE},
    {"REC_TAG", SNK_REC_TAG},
    {"REC_STATUS", SNK_REC_STATUS},
    {"REC_LEVEL", SNK_REC_LEVEL},
    {"REC_VALID", SNK_REC_VALID},
    {"REC_SCALE", SNK_REC_SCALE},
    {"REC_CYCLES", SNK_REC_CYCLES},
    {"REC_INDEX", SNK_REC_INDEX},
    {"ERR_NONE", SNK_ERR_NONE},
    {"ERR_DESC", SNK_ERR_DESC},
    {"ERR_ALIGN", SNK_ERR_ALIGN},
    {"ERR_CAPACITY", SNK_ERR_CAPACITY},
    {"ERR_LEVEL", SNK_ERR_LEVEL},
    {"ERR_KEYDIR", SNK_ERR_KEYDIR},
    {"ERR_AXI_RD", SNK_ERR_AXI_RD},
    {"ERR_AXI_WR", SNK_ERR_AXI_WR},
    {"ERR_ABORT", SNK_ERR_ABORT},
    {"ERR_CANCELLED", SNK_ERR_CANCELLED},
    {"KEYDIR_ENTRY_BYTES", SNK_KEYDIR_ENTRY_BYTES},
    {"KEYDIR_GALOIS", SNK_KEYDIR_GALOIS},
    {"KEYDIR_FLAGS", SNK_KEYDIR_FLAGS},
    {"KEYDIR_FLAG_RELIN", SNK_KEYDIR_FLAG_RELIN},
    {"KEY_GALOIS", SNK_KEY_GALOIS},
    {"KEY_FLAGS", SNK_KEY_FLAGS},
    {"KEY_FLAG_RELIN", SNK_KEY_FLAG_RELIN},
    {"KEYDIR_KEY", SNK_KEYDIR_KEY},
    {"CT_LOG_N", SNK_CT_LOG_N},
    {"CT_LEVEL", SNK_CT_LEVEL},
    {"CT_SCALE", SNK_CT_SCALE},
    {"CTX_LOG_N", SNK_CTX_LOG_N},
    {"CTX_TOP", SNK_CTX_TOP},
    {"CTX_SPECIAL", SNK_CTX_SPECIAL},
    {"CTX_DNUM", SNK_CTX_DNUM},
    {"CTX_ALPHA", SNK_CTX_ALPHA},
};

#define COUNT(table) (sizeof(table) / sizeof((table)[0]))

static int lookup(const struct named_value *table, unsigned size, const char *name) {
  for (unsigned i = 0; i < size; i++)
    if (strcmp(table[i].name, name) == 0) return (int)table[i].value;
  return -1;
}

int snk_tb_reg_offset(const char *name) { return lookup(registers, COUNT(registers), name); }

int snk_tb_constant(const char *name) { return lookup(constants, COUNT(constants), name); }

// Shift and width of a contiguous field mask
int snk_tb_reg_field(const char *name, unsigned *shift, unsigned *width) {
  for (unsigned i = 0; i < COUNT(fields); i++) {
    if (strcmp(fields[i].name, name) != 0) continue;
    unsigned mask = fields[i].mask;
    *shift = 0;
    *width = 0;
    while (mask && !(mask & 1u)) {
      mask >>= 1;
      (*shift)++;
    }
    while (mask & 1u) {
      mask >>= 1;
      (*width)++;
    }
    return 0;
  }
  return -1;
}

#ifdef __cplusplus
}
#endif
