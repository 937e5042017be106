/* Register offsets of the software header, looked up by name from the testbench */
#include <string.h>
#include "../../sw/include/fn_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

struct fn_reg_name {
  const char *name;
  unsigned offset;
};

static const struct fn_reg_name fn_reg_names[] = {
  {"ID", FN_REG_ID},
  {"VERSION", FN_REG_VERSION},
  {"RUN_CTRL", FN_REG_RUN_CTRL},
  {"RUN_CFG", FN_REG_RUN_CFG},
  {"MAX_TOKENS", FN_REG_MAX_TOKENS},
  {"EOS_ID", FN_REG_EOS_ID},
  {"HIST_BASE_LO", FN_REG_HIST_BASE_LO},
  {"HIST_BASE_HI", FN_REG_HIST_BASE_HI},
  {"HIST_SIZE_LOG2", FN_REG_HIST_SIZE_LOG2},
  {"PROMPT_LEN", FN_REG_PROMPT_LEN},
  {"COMMITTED", FN_REG_COMMITTED},
  {"GENERATED", FN_REG_GENERATED},
  {"STATUS", FN_REG_STATUS},
  {"IRQ_STATUS", FN_REG_IRQ_STATUS},
  {"IRQ_ENABLE", FN_REG_IRQ_ENABLE},
  {"CTX_ABORT", FN_REG_CTX_ABORT},
  {"PERF_CTRL", FN_REG_PERF_CTRL},
  {"LAST_RESTART", FN_REG_LAST_RESTART},
  {"CYCLES_LO", FN_REG_CYCLES_LO},
  {"CYCLES_HI", FN_REG_CYCLES_HI},
  {"MAC_BUSY_LO", FN_REG_MAC_BUSY_LO},
  {"WEIGHTS_LO", FN_REG_WEIGHTS_LO},
  {"CB_READS_LO", FN_REG_CB_READS_LO},
  {"ACCEPTED", FN_REG_ACCEPTED},
  {"REJECTED", FN_REG_REJECTED},
  {"SQUASHES", FN_REG_SQUASHES},
  {"STEPS", FN_REG_STEPS},
  {"TREE_SHAPE", FN_REG_TREE_SHAPE},
  {"CTX0", FN_CTX_BANK_BASE0},
  {"CTX1", FN_CTX_BANK_BASE1},
  {"PROG_BASE_LO", FN_CTX_PROG_BASE_LO},
  {"PROG_BASE_HI", FN_CTX_PROG_BASE_HI},
  {"PROG_LEN", FN_CTX_PROG_LEN},
  {"ARM", FN_CTX_ARM},
  {"LSIZE0", FN_CTX_LAYER_SIZE0},
  {"LSIZE3", FN_CTX_LAYER_SIZE3},
  {"KV_BASE_LO", FN_CTX_KV_BASE_LO},
  {"KV_BASE_HI", FN_CTX_KV_BASE_HI},
  {"KV_CAP_LOG2", FN_CTX_KV_CAP_LOG2},
  {"KV_SEED_LEN", FN_CTX_KV_SEED_LEN},
  {"KV_LEN", FN_CTX_KV_LEN},
  {"TB_WIN_BASE", FN_CTX_TB_WIN_BASE},
  {"TB_WIN_LIMIT", FN_CTX_TB_WIN_LIMIT},
  {"BASE2_LO", FN_CTX_BASE_LO(2)},
  {"BASE7_HI", FN_CTX_BASE_HI(7)},
  {"WDOG_LIMIT", FN_CTX_WDOG_LIMIT},
  {"RETRY_BUDGET", FN_CTX_RETRY_BUDGET},
  {"FAULT_INFO", FN_CTX_FAULT_INFO},
  {"FAULT_ADDR_LO", FN_CTX_FAULT_ADDR_LO},
  {"FAULT_ADDR_HI", FN_CTX_FAULT_ADDR_HI},
  {"CTX_STATUS", FN_CTX_STATUS},
  {"SQUASH_FAULTS", FN_CTX_SQUASH_FAULTS},
  {"ROT_N", FN_CTX_ROT_N},
  {"ROT_UPPER", FN_CTX_ROT_UPPER},
  {"ROT_LOWER", FN_CTX_ROT_LOWER},
  {"HMAT_UPPER", FN_CTX_HMAT_UPPER},
  {"HMAT_LOWER", FN_CTX_HMAT_LOWER},
  {"ID_VALUE", FN_ID_VALUE},
  {"VERSION_VALUE", FN_VERSION_VALUE},
};

/* Offset of a register in the header, or -1 when the header has no such name */
long long fn_regs_header_offset(const char *name) {
  for (unsigned i = 0; i < sizeof fn_reg_names / sizeof fn_reg_names[0]; i++) {
    if (strcmp(fn_reg_names[i].name, name) == 0) return fn_reg_names[i].offset;
  }
  return -1;
}

#ifdef __cplusplus
}
#endif
