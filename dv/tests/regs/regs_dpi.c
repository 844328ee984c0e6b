#include <string.h>

#include "../../../sw/bd_l2_regs.h"

enum access { ACCESS_RO, ACCESS_RW, ACCESS_W1C, ACCESS_WO };

struct reg_entry {
  const char *name;
  unsigned offset;
  unsigned reset;
  int access;
  unsigned write_mask;
};

struct named_value {
  const char *name;
  unsigned value;
};

#define REG(n, a, m) {#n, BD_L2_##n##_OFFSET, BD_L2_##n##_RESET, a, m}
#define CNT(c) {"CNT" #c, BD_L2_CNT_OFFSET(c), BD_L2_CNT_RESET, ACCESS_RO, 0u}
#define VALUE(n) {#n, BD_L2_##n}
#define FIELD(n) {#n "_SHIFT", BD_L2_##n##_SHIFT}, {#n "_MASK", BD_L2_##n##_MASK}

/* STATUS follows the inputs, so its reset is taken as zero with the ports shut */
#define BD_L2_STATUS_RESET 0u
#define BD_L2_CNT_CLEAR_RESET 0u
#define BD_L2_LOG_POP_RESET 0u

static const struct reg_entry regs[] = {
    REG(ID, ACCESS_RO, 0u),
    REG(VERSION, ACCESS_RO, 0u),
    REG(CTRL, ACCESS_RW, BD_L2_CTRL_LOG_EN_MASK),
    REG(STATUS, ACCESS_RO, 0u),
    REG(BACKOFF_BASE, ACCESS_RW, BD_L2_BACKOFF_BASE_CYCLES_MASK),
    REG(ESC_THRESHOLD, ACCESS_RW, BD_L2_ESC_THRESHOLD_ATTEMPTS_MASK),
    REG(ECC_INJECT, ACCESS_RW, BD_L2_ECC_INJECT_FLIP_MASK),
    REG(IRQ_STATUS, ACCESS_W1C, BD_L2_IRQ_STATUS_CLASS_MASK),
    REG(IRQ_ENABLE, ACCESS_RW, BD_L2_IRQ_ENABLE_CLASS_MASK),
    REG(CNT_CLEAR, ACCESS_WO, BD_L2_CNT_CLEAR_CLASS_MASK | BD_L2_CNT_CLEAR_OVERFLOW_MASK),
    REG(LOG_STATUS, ACCESS_RO, 0u),
    REG(LOG_POP, ACCESS_WO, BD_L2_LOG_POP_POP_MASK),
    REG(LOG_DATA0, ACCESS_RO, 0u),
    REG(LOG_DATA1, ACCESS_RO, 0u),
    REG(LOG_DATA2, ACCESS_RO, 0u),
    CNT(0),
    CNT(1),
    CNT(2),
    CNT(3),
    CNT(4),
    CNT(5),
    CNT(6),
    CNT(7),
};

static const struct named_value values[] = {
    VALUE(ID_OFFSET),
    VALUE(ID_RESET),
    VALUE(VERSION_OFFSET),
    VALUE(VERSION_RESET),
    VALUE(CTRL_OFFSET),
    VALUE(STATUS_OFFSET),
    VALUE(BACKOFF_BASE_OFFSET),
    VALUE(BACKOFF_BASE_RESET),
    VALUE(ESC_THRESHOLD_OFFSET),
    VALUE(ESC_THRESHOLD_RESET),
    VALUE(ECC_INJECT_OFFSET),
    VALUE(IRQ_STATUS_OFFSET),
    VALUE(IRQ_ENABLE_OFFSET),
    VALUE(CNT_CLEAR_OFFSET),
    VALUE(LOG_STATUS_OFFSET),
    VALUE(LOG_POP_OFFSET),
    VALUE(LOG_DATA0_OFFSET),
    VALUE(LOG_DATA1_OFFSET),
    VALUE(LOG_DATA2_OFFSET),
    VALUE(CNT_BASE),
    VALUE(LOG_DEPTH),
    VALUE(NUM_CLASSES),
    VALUE(CLASS_INTEGRITY),
    VALUE(CLASS_FORMAT),
    VALUE(CLASS_STALE),
    VALUE(CLASS_REPLAY),
    VALUE(CLASS_PROTOCOL),
    VALUE(CLASS_CORE),
    VALUE(CLASS_ECC_CORR),
    VALUE(CLASS_ECC_UNCORR),
    VALUE(SYN_CRC),
    VALUE(SYN_STALE_EPOCH),
    VALUE(SYN_UNEXPECTED),
    VALUE(SYN_ECC_CORRECTED),
    VALUE(SYN_ECC_UNCORRECTED),
    VALUE(SYN_SRSP_BEAT),
    VALUE(SRC_FABRIC),
    VALUE(SRC_ECC),
    FIELD(VERSION_MAJOR),
    FIELD(CTRL_LOG_EN),
    FIELD(STATUS_FABRIC_OPEN),
    FIELD(STATUS_PORTS_OPEN),
    FIELD(STATUS_EPOCH),
    FIELD(STATUS_CLUSTER_ID),
    FIELD(BACKOFF_BASE_CYCLES),
    FIELD(ESC_THRESHOLD_ATTEMPTS),
    FIELD(ECC_INJECT_FLIP),
    FIELD(ECC_INJECT_ARM),
    FIELD(IRQ_STATUS_CLASS),
    FIELD(IRQ_ENABLE_CLASS),
    FIELD(CNT_CLEAR_CLASS),
    FIELD(CNT_CLEAR_OVERFLOW),
    FIELD(LOG_STATUS_LEVEL),
    FIELD(LOG_STATUS_OVERFLOW),
    FIELD(LOG_POP_POP),
    FIELD(LOG_DATA0_SYNDROME),
    FIELD(LOG_DATA0_SOURCE),
    FIELD(LOG_DATA0_MSG_TYPE),
    FIELD(LOG_DATA0_SRC_NODE),
    FIELD(LOG_DATA0_CORE),
    FIELD(LOG_DATA0_VALID),
    FIELD(LOG_DATA1_ADDR_LO),
    FIELD(LOG_DATA2_ADDR_HI),
    FIELD(CNT_COUNT),
};

/* the simulator may build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

int hdr_num_regs(void) { return (int)(sizeof(regs) / sizeof(regs[0])); }

/* what: 0 offset, 1 reset value, 2 access kind, 3 writable bits */
int hdr_reg(int index, int what) {
  const struct reg_entry *entry = &regs[index];
  switch (what) {
    case 0:
      return (int)entry->offset;
    case 1:
      return (int)entry->reset;
    case 2:
      return entry->access;
    default:
      return (int)entry->write_mask;
  }
}

/* unknown names give 0xDEAD0000 so the testbench fails on them */
int hdr_value(const char *name) {
  for (unsigned i = 0; i < sizeof(values) / sizeof(values[0]); i++) {
    if (strcmp(values[i].name, name) == 0) return (int)values[i].value;
  }
  return (int)0xDEAD0000u;
}

#ifdef __cplusplus
}
#endif
