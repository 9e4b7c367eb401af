#include <stdio.h>

#include "jf_lsc_regs.h"

static unsigned popcount(unsigned value) {
  unsigned count = 0;
  while (value != 0u) {
    count += value & 1u;
    value >>= 1;
  }
  return count;
}

/* a field mask must be one run of ones starting at its shift */
static void field(const char *name, unsigned mask, unsigned shift) {
  unsigned run = (1u << popcount(mask)) - 1u;
  if (mask != (run << shift)) {
    printf("FIELD_MISMATCH %s 0x%08x\n", name, mask);
  }
}

/* a one-bit field must be the bit at its shift */
static void flag(const char *name, unsigned bit, unsigned shift) {
  if (bit != (1u << shift)) {
    printf("FIELD_MISMATCH %s 0x%08x\n", name, bit);
  }
}

static void same(const char *name, unsigned value, unsigned expected) {
  if (value != expected) {
    printf("FIELD_MISMATCH %s 0x%08x\n", name, value);
  }
}

int main(void) {
  printf("REG_ID 0x%08x\n", (unsigned)(JF_LSC_ID));
  printf("REG_PARAMS 0x%08x\n", (unsigned)(JF_LSC_PARAMS));
  printf("REG_CTRL 0x%08x\n", (unsigned)(JF_LSC_CTRL));
  printf("REG_STATUS 0x%08x\n", (unsigned)(JF_LSC_STATUS));
  printf("REG_BOOT_PC 0x%08x\n", (unsigned)(JF_LSC_BOOT_PC));
  printf("REG_DEV0_BASE 0x%08x\n", (unsigned)(JF_LSC_DEV0_BASE));
  printf("REG_DEV0_MASK 0x%08x\n", (unsigned)(JF_LSC_DEV0_MASK));
  printf("REG_DEV1_BASE 0x%08x\n", (unsigned)(JF_LSC_DEV1_BASE));
  printf("REG_DEV1_MASK 0x%08x\n", (unsigned)(JF_LSC_DEV1_MASK));
  printf("REG_SYNDROME 0x%08x\n", (unsigned)(JF_LSC_SYNDROME));
  printf("REG_MISMATCH_CYCLE_LO 0x%08x\n", (unsigned)(JF_LSC_MISMATCH_CYCLE_LO));
  printf("REG_MISMATCH_CYCLE_HI 0x%08x\n", (unsigned)(JF_LSC_MISMATCH_CYCLE_HI));
  printf("REG_MISMATCH_COUNT 0x%08x\n", (unsigned)(JF_LSC_MISMATCH_COUNT));
  printf("REG_ECC_CORRECTED 0x%08x\n", (unsigned)(JF_LSC_ECC_CORRECTED));
  printf("REG_BUS_ERROR 0x%08x\n", (unsigned)(JF_LSC_BUS_ERROR));
  printf("REG_SELFTEST 0x%08x\n", (unsigned)(JF_LSC_SELFTEST));
  printf("REG_IRQ_ENABLE 0x%08x\n", (unsigned)(JF_LSC_IRQ_ENABLE));
  printf("REG_IRQ_STATUS 0x%08x\n", (unsigned)(JF_LSC_IRQ_STATUS));
  printf("REG_CYCLE_LO 0x%08x\n", (unsigned)(JF_LSC_CYCLE_LO));
  printf("REG_CYCLE_HI 0x%08x\n", (unsigned)(JF_LSC_CYCLE_HI));
  printf("ID_VALUE 0x%08x\n", (unsigned)(JF_LSC_ID_VALUE));
  printf("PARAMS_LAG_LSB 0x%08x\n", (unsigned)(JF_LSC_PARAMS_LAG_SHIFT));
  printf("PARAMS_MAX_READS_LSB 0x%08x\n", (unsigned)(JF_LSC_PARAMS_MAX_READS_SHIFT));
  printf("PARAMS_STORE_DEPTH_LSB 0x%08x\n", (unsigned)(JF_LSC_PARAMS_STORE_DEPTH_SHIFT));
  printf("PARAMS_RETIRE_DIST_LSB 0x%08x\n", (unsigned)(JF_LSC_PARAMS_RETIRE_DIST_SHIFT));
  printf("PARAMS_STATE_WORDS_LSB 0x%08x\n", (unsigned)(JF_LSC_PARAMS_STATE_WORDS_SHIFT));
  printf("PARAMS_LAG_W 0x%08x\n", (unsigned)(popcount(JF_LSC_PARAMS_LAG_MASK)));
  printf("PARAMS_MAX_READS_W 0x%08x\n", (unsigned)(popcount(JF_LSC_PARAMS_MAX_READS_MASK)));
  printf("PARAMS_STORE_DEPTH_W 0x%08x\n", (unsigned)(popcount(JF_LSC_PARAMS_STORE_DEPTH_MASK)));
  printf("PARAMS_RETIRE_DIST_W 0x%08x\n", (unsigned)(popcount(JF_LSC_PARAMS_RETIRE_DIST_MASK)));
  printf("CTRL_RUN_BIT 0x%08x\n", (unsigned)(JF_LSC_CTRL_RUN_SHIFT));
  printf("CTRL_SCRUB_EN_BIT 0x%08x\n", (unsigned)(JF_LSC_CTRL_SCRUB_EN_SHIFT));
  printf("STATUS_STATE_LSB 0x%08x\n", (unsigned)(JF_LSC_STATUS_STATE_SHIFT));
  printf("STATUS_STATE_W 0x%08x\n", (unsigned)(popcount(JF_LSC_STATUS_STATE_MASK)));
  printf("STATUS_CAUSE_LSB 0x%08x\n", (unsigned)(JF_LSC_STATUS_CAUSE_SHIFT));
  printf("STATUS_CAUSE_W 0x%08x\n", (unsigned)(popcount(JF_LSC_STATUS_CAUSE_MASK)));
  printf("STATUS_REPLAY_BIT 0x%08x\n", (unsigned)(JF_LSC_STATUS_REPLAY_SHIFT));
  printf("STATUS_HOLD_BIT 0x%08x\n", (unsigned)(JF_LSC_STATUS_HOLD_SHIFT));
  printf("ST_STOPPED 0x%08x\n", (unsigned)(JF_LSC_STATE_STOPPED));
  printf("ST_RUN 0x%08x\n", (unsigned)(JF_LSC_STATE_RUN));
  printf("ST_FROZEN 0x%08x\n", (unsigned)(JF_LSC_STATE_FROZEN));
  printf("ST_DRAIN 0x%08x\n", (unsigned)(JF_LSC_STATE_DRAIN));
  printf("ST_RESTORE 0x%08x\n", (unsigned)(JF_LSC_STATE_RESTORE));
  printf("ST_ACKED 0x%08x\n", (unsigned)(JF_LSC_STATE_ACKED));
  printf("ST_ISOLATED 0x%08x\n", (unsigned)(JF_LSC_STATE_ISOLATED));
  printf("ST_FAILED 0x%08x\n", (unsigned)(JF_LSC_STATE_FAILED));
  printf("CAUSE_ECC 0x%08x\n", (unsigned)(JF_LSC_CAUSE_ECC_SHIFT));
  printf("CAUSE_QUEUE_PARITY 0x%08x\n", (unsigned)(JF_LSC_CAUSE_QUEUE_PARITY_SHIFT));
  printf("CAUSE_STATE_PARITY 0x%08x\n", (unsigned)(JF_LSC_CAUSE_STATE_PARITY_SHIFT));
  printf("CAUSE_REPLAY 0x%08x\n", (unsigned)(JF_LSC_CAUSE_REPLAY_SHIFT));
  printf("SYNDROME_GROUPS 0x%08x\n", (unsigned)(popcount(JF_LSC_SYNDROME_GROUPS_MASK)));
  printf("SYNDROME_VALID_BIT 0x%08x\n", (unsigned)(JF_LSC_SYNDROME_VALID_SHIFT));
  printf("BUS_ERROR_WRITE_BIT 0x%08x\n", (unsigned)(JF_LSC_BUS_ERROR_WRITE_SHIFT));
  printf("SELFTEST_START_BIT 0x%08x\n", (unsigned)(JF_LSC_SELFTEST_START_SHIFT));
  printf("SELFTEST_BUSY_BIT 0x%08x\n", (unsigned)(JF_LSC_SELFTEST_BUSY_SHIFT));
  printf("SELFTEST_DONE_BIT 0x%08x\n", (unsigned)(JF_LSC_SELFTEST_DONE_SHIFT));
  printf("SELFTEST_PASS_BIT 0x%08x\n", (unsigned)(JF_LSC_SELFTEST_PASS_SHIFT));
  printf("EV_MISMATCH 0x%08x\n", (unsigned)(JF_LSC_EV_MISMATCH_SHIFT));
  printf("EV_FATAL 0x%08x\n", (unsigned)(JF_LSC_EV_FATAL_SHIFT));
  printf("EV_ISOLATED 0x%08x\n", (unsigned)(JF_LSC_EV_ISOLATED_SHIFT));
  printf("EV_BUS_ERROR 0x%08x\n", (unsigned)(JF_LSC_EV_BUS_ERROR_SHIFT));
  printf("EV_ECC_CORRECTED 0x%08x\n", (unsigned)(JF_LSC_EV_ECC_CORRECTED_SHIFT));
  printf("EV_SELFTEST_DONE 0x%08x\n", (unsigned)(JF_LSC_EV_SELFTEST_DONE_SHIFT));
  printf("EV_SYNC_ERROR 0x%08x\n", (unsigned)(JF_LSC_EV_SYNC_ERROR_SHIFT));
  printf("NUM_EVENTS 0x%08x\n", (unsigned)(popcount(JF_LSC_EVENTS_MASK)));
  printf("RST_BOOT_PC 0x%08x\n", (unsigned)(JF_LSC_BOOT_PC_RESET));

  field("PARAMS_LAG", JF_LSC_PARAMS_LAG_MASK, JF_LSC_PARAMS_LAG_SHIFT);
  field("PARAMS_MAX_READS", JF_LSC_PARAMS_MAX_READS_MASK, JF_LSC_PARAMS_MAX_READS_SHIFT);
  field("PARAMS_STORE_DEPTH", JF_LSC_PARAMS_STORE_DEPTH_MASK, JF_LSC_PARAMS_STORE_DEPTH_SHIFT);
  field("PARAMS_RETIRE_DIST", JF_LSC_PARAMS_RETIRE_DIST_MASK, JF_LSC_PARAMS_RETIRE_DIST_SHIFT);
  field("PARAMS_STATE_WORDS", JF_LSC_PARAMS_STATE_WORDS_MASK, JF_LSC_PARAMS_STATE_WORDS_SHIFT);
  field("STATUS_STATE", JF_LSC_STATUS_STATE_MASK, JF_LSC_STATUS_STATE_SHIFT);
  field("STATUS_CAUSE", JF_LSC_STATUS_CAUSE_MASK, JF_LSC_STATUS_CAUSE_SHIFT);
  field("SYNDROME_GROUPS", JF_LSC_SYNDROME_GROUPS_MASK, 0u);
  field("EVENTS", JF_LSC_EVENTS_MASK, 0u);

  /* the STATE_WORDS field must hold the largest build, 64 words */
  if ((JF_LSC_PARAMS_STATE_WORDS_MASK >> JF_LSC_PARAMS_STATE_WORDS_SHIFT) < 64u) {
    printf("FIELD_MISMATCH PARAMS_STATE_WORDS_WIDTH 0x%08x\n", JF_LSC_PARAMS_STATE_WORDS_MASK);
  }

  flag("CTRL_RUN", JF_LSC_CTRL_RUN, JF_LSC_CTRL_RUN_SHIFT);
  flag("CTRL_SCRUB_EN", JF_LSC_CTRL_SCRUB_EN, JF_LSC_CTRL_SCRUB_EN_SHIFT);
  flag("STATUS_REPLAY", JF_LSC_STATUS_REPLAY, JF_LSC_STATUS_REPLAY_SHIFT);
  flag("STATUS_HOLD", JF_LSC_STATUS_HOLD, JF_LSC_STATUS_HOLD_SHIFT);
  flag("CAUSE_ECC", JF_LSC_CAUSE_ECC, JF_LSC_CAUSE_ECC_SHIFT);
  flag("CAUSE_QUEUE_PARITY", JF_LSC_CAUSE_QUEUE_PARITY, JF_LSC_CAUSE_QUEUE_PARITY_SHIFT);
  flag("CAUSE_STATE_PARITY", JF_LSC_CAUSE_STATE_PARITY, JF_LSC_CAUSE_STATE_PARITY_SHIFT);
  flag("CAUSE_REPLAY", JF_LSC_CAUSE_REPLAY, JF_LSC_CAUSE_REPLAY_SHIFT);
  flag("SYNDROME_VALID", JF_LSC_SYNDROME_VALID, JF_LSC_SYNDROME_VALID_SHIFT);
  flag("BUS_ERROR_WRITE", JF_LSC_BUS_ERROR_WRITE, JF_LSC_BUS_ERROR_WRITE_SHIFT);
  flag("SELFTEST_START", JF_LSC_SELFTEST_START, JF_LSC_SELFTEST_START_SHIFT);
  flag("SELFTEST_BUSY", JF_LSC_SELFTEST_BUSY, JF_LSC_SELFTEST_BUSY_SHIFT);
  flag("SELFTEST_DONE", JF_LSC_SELFTEST_DONE, JF_LSC_SELFTEST_DONE_SHIFT);
  flag("SELFTEST_PASS", JF_LSC_SELFTEST_PASS, JF_LSC_SELFTEST_PASS_SHIFT);
  flag("EV_MISMATCH", JF_LSC_EV_MISMATCH, JF_LSC_EV_MISMATCH_SHIFT);
  flag("EV_FATAL", JF_LSC_EV_FATAL, JF_LSC_EV_FATAL_SHIFT);
  flag("EV_ISOLATED", JF_LSC_EV_ISOLATED, JF_LSC_EV_ISOLATED_SHIFT);
  flag("EV_BUS_ERROR", JF_LSC_EV_BUS_ERROR, JF_LSC_EV_BUS_ERROR_SHIFT);
  flag("EV_ECC_CORRECTED", JF_LSC_EV_ECC_CORRECTED, JF_LSC_EV_ECC_CORRECTED_SHIFT);
  flag("EV_SELFTEST_DONE", JF_LSC_EV_SELFTEST_DONE, JF_LSC_EV_SELFTEST_DONE_SHIFT);
  flag("EV_SYNC_ERROR", JF_LSC_EV_SYNC_ERROR, JF_LSC_EV_SYNC_ERROR_SHIFT);
  flag("SYNDROME_GROUP_LAST", JF_LSC_SYNDROME_GROUP(popcount(JF_LSC_SYNDROME_GROUPS_MASK) - 1u),
       popcount(JF_LSC_SYNDROME_GROUPS_MASK) - 1u);

  /* the indexed device region macros must match the named offsets */
  same("DEV_BASE_0", JF_LSC_DEV_BASE(0), JF_LSC_DEV0_BASE);
  same("DEV_MASK_0", JF_LSC_DEV_MASK(0), JF_LSC_DEV0_MASK);
  same("DEV_BASE_1", JF_LSC_DEV_BASE(1), JF_LSC_DEV1_BASE);
  same("DEV_MASK_1", JF_LSC_DEV_MASK(1), JF_LSC_DEV1_MASK);
  return 0;
}
