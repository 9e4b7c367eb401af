#include <stdio.h>

#include "jf_fcu_regs.h"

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

int main(void) {
  printf("REG_ID 0x%08x\n", (unsigned)(JF_FCU_ID));
  printf("REG_PARAMS 0x%08x\n", (unsigned)(JF_FCU_PARAMS));
  printf("REG_CTRL 0x%08x\n", (unsigned)(JF_FCU_CTRL));
  printf("REG_ALARM_TIMEOUT 0x%08x\n", (unsigned)(JF_FCU_ALARM_TIMEOUT));
  printf("REG_ALARM_ACK 0x%08x\n", (unsigned)(JF_FCU_ALARM_ACK));
  printf("REG_ERR_CFG 0x%08x\n", (unsigned)(JF_FCU_ERR_CFG));
  printf("REG_ERR_PERIOD 0x%08x\n", (unsigned)(JF_FCU_ERR_PERIOD));
  printf("REG_ERR_MIN 0x%08x\n", (unsigned)(JF_FCU_ERR_MIN));
  printf("REG_ERR_RELEASE 0x%08x\n", (unsigned)(JF_FCU_ERR_RELEASE));
  printf("REG_RST_TIMEOUT 0x%08x\n", (unsigned)(JF_FCU_RST_TIMEOUT));
  printf("REG_RB_CFG 0x%08x\n", (unsigned)(JF_FCU_RB_CFG));
  printf("REG_RB_WINDOW 0x%08x\n", (unsigned)(JF_FCU_RB_WINDOW));
  printf("REG_RB_TIMEOUT 0x%08x\n", (unsigned)(JF_FCU_RB_TIMEOUT));
  printf("REG_TEST 0x%08x\n", (unsigned)(JF_FCU_TEST));
  printf("REG_LOCK 0x%08x\n", (unsigned)(JF_FCU_LOCK));
  printf("REG_KEY 0x%08x\n", (unsigned)(JF_FCU_KEY));
  printf("REG_ESC_PROF0 0x%08x\n", (unsigned)(JF_FCU_ESC_PROF(0)));
  printf("REG_EVENTS 0x%08x\n", (unsigned)(JF_FCU_EVENTS));
  printf("REG_EVENT_EN 0x%08x\n", (unsigned)(JF_FCU_EVENT_EN));
  printf("REG_INTFAULT 0x%08x\n", (unsigned)(JF_FCU_INTFAULT));
  printf("REG_STATE 0x%08x\n", (unsigned)(JF_FCU_STATE));
  printf("REG_PAIR_STATE 0x%08x\n", (unsigned)(JF_FCU_PAIR_STATE));
  printf("REG_PAIR_ATTEMPT 0x%08x\n", (unsigned)(JF_FCU_PAIR_ATTEMPT));
  printf("REG_LOG_STATUS 0x%08x\n", (unsigned)(JF_FCU_LOG_STATUS));
  printf("REG_LOG_OVERFLOW 0x%08x\n", (unsigned)(JF_FCU_LOG_OVERFLOW));
  printf("REG_LOG_HEAD 0x%08x\n", (unsigned)(JF_FCU_LOG_HEAD));
  printf("REG_LOG_HEAD_TS_LO 0x%08x\n", (unsigned)(JF_FCU_LOG_HEAD_TS_LO));
  printf("REG_LOG_HEAD_TS_HI 0x%08x\n", (unsigned)(JF_FCU_LOG_HEAD_TS_HI));
  printf("REG_LOG_POP 0x%08x\n", (unsigned)(JF_FCU_LOG_POP));
  printf("REG_FF_INFO 0x%08x\n", (unsigned)(JF_FCU_FF_INFO));
  printf("REG_FF_TS_LO 0x%08x\n", (unsigned)(JF_FCU_FF_TS_LO));
  printf("REG_FF_TS_HI 0x%08x\n", (unsigned)(JF_FCU_FF_TS_HI));
  printf("REG_STATUS0 0x%08x\n", (unsigned)(JF_FCU_STATUS(0)));
  printf("REG_INJECT0 0x%08x\n", (unsigned)(JF_FCU_INJECT(0)));
  printf("REG_LEVEL0 0x%08x\n", (unsigned)(JF_FCU_LEVEL(0)));
  printf("REG_POLICY0 0x%08x\n", (unsigned)(JF_FCU_POLICY(0)));
  printf("ID_VALUE 0x%08x\n", (unsigned)(JF_FCU_ID_VALUE));
  printf("KEY_FIRST 0x%08x\n", (unsigned)(JF_FCU_KEY_FIRST));
  printf("KEY_SECOND 0x%08x\n", (unsigned)(JF_FCU_KEY_SECOND));
  printf("CTRL_ALARM_EN_BIT 0x%08x\n", (unsigned)(JF_FCU_CTRL_ALARM_EN_SHIFT));
  printf("CTRL_RST_REQ_EN_BIT 0x%08x\n", (unsigned)(JF_FCU_CTRL_RST_REQ_EN_SHIFT));
  printf("TEST_MISMATCH_BIT 0x%08x\n", (unsigned)(JF_FCU_TEST_MISMATCH_SHIFT));
  printf("TEST_PARITY_BIT 0x%08x\n", (unsigned)(JF_FCU_TEST_PARITY_SHIFT));
  printf("RB_LIMIT_LSB 0x%08x\n", (unsigned)(JF_FCU_RB_CFG_LIMIT_SHIFT));
  printf("RB_SPARE_LSB 0x%08x\n", (unsigned)(JF_FCU_RB_CFG_SPARES_SHIFT));
  printf("ESC_THRESHOLD_LSB 0x%08x\n", (unsigned)(JF_FCU_ESC_THRESHOLD_SHIFT));
  printf("ESC_LEAK_LSB 0x%08x\n", (unsigned)(JF_FCU_ESC_LEAK_SHIFT));
  printf("STATE_FATAL_BIT 0x%08x\n", (unsigned)(JF_FCU_STATE_FATAL_SHIFT));
  printf("STATE_ASSERTED_BIT 0x%08x\n", (unsigned)(JF_FCU_STATE_ASSERTED_SHIFT));
  printf("STATE_PIN_BIT 0x%08x\n", (unsigned)(JF_FCU_STATE_PIN_SHIFT));
  printf("STATE_RELEASE_BIT 0x%08x\n", (unsigned)(JF_FCU_STATE_RELEASE_SHIFT));
  printf("STATE_ACK_SEEN_BIT 0x%08x\n", (unsigned)(JF_FCU_STATE_ACK_SEEN_SHIFT));
  printf("STATE_ARMED_BIT 0x%08x\n", (unsigned)(JF_FCU_STATE_ARMED_SHIFT));
  printf("STATE_PENDING_BIT 0x%08x\n", (unsigned)(JF_FCU_STATE_PENDING_SHIFT));
  printf("STATE_RST_LSB 0x%08x\n", (unsigned)(JF_FCU_STATE_RST_SHIFT));
  printf("STATE_GLOBAL_LSB 0x%08x\n", (unsigned)(JF_FCU_STATE_GLOBAL_SHIFT));
  printf("STATE_ISOLATE_LSB 0x%08x\n", (unsigned)(JF_FCU_STATE_ISOLATE_SHIFT));
  printf("ENTRY_INDEX_LSB 0x%08x\n", (unsigned)(JF_FCU_ENTRY_INDEX_SHIFT));
  printf("ENTRY_SEV_LSB 0x%08x\n", (unsigned)(JF_FCU_ENTRY_SEV_SHIFT));
  printf("ENTRY_ESC_BIT 0x%08x\n", (unsigned)(JF_FCU_ENTRY_ESC_SHIFT));
  printf("ENTRY_VALID_BIT 0x%08x\n", (unsigned)(JF_FCU_ENTRY_VALID_SHIFT));
  printf("RST_ALARM_TIMEOUT 0x%08x\n", (unsigned)(JF_FCU_ALARM_TIMEOUT_RESET));
  printf("RST_ERR_PERIOD 0x%08x\n", (unsigned)(JF_FCU_ERR_PERIOD_RESET));
  printf("RST_ERR_MIN 0x%08x\n", (unsigned)(JF_FCU_ERR_MIN_RESET));
  printf("RST_RST_TIMEOUT 0x%08x\n", (unsigned)(JF_FCU_RST_TIMEOUT_RESET));
  printf("RST_RB_CFG 0x%08x\n", (unsigned)(JF_FCU_RB_CFG_RESET));
  printf("RST_RB_WINDOW 0x%08x\n", (unsigned)(JF_FCU_RB_WINDOW_RESET));
  printf("RST_RB_TIMEOUT 0x%08x\n", (unsigned)(JF_FCU_RB_TIMEOUT_RESET));
  printf("MIN_RB_WINDOW 0x%08x\n", (unsigned)(JF_FCU_RB_WINDOW_MIN));
  printf("SEV_IGNORE 0x%08x\n", (unsigned)(JF_FCU_SEV_IGNORE));
  printf("SEV_INTERRUPT 0x%08x\n", (unsigned)(JF_FCU_SEV_INTERRUPT));
  printf("SEV_RECOVERABLE 0x%08x\n", (unsigned)(JF_FCU_SEV_RECOVERABLE));
  printf("SEV_FATAL 0x%08x\n", (unsigned)(JF_FCU_SEV_FATAL));
  printf("SEV_W 0x%08x\n", (unsigned)(popcount(JF_FCU_POLICY_SEV_MASK)));
  printf("PAIR_W 0x%08x\n", (unsigned)(popcount(JF_FCU_POLICY_PAIR_MASK)));
  printf("PROFILE_W 0x%08x\n", (unsigned)(popcount(JF_FCU_POLICY_PROFILE_MASK)));
  printf("NUM_PROFILES 0x%08x\n", (unsigned)(JF_FCU_NUM_PROFILES));
  printf("FILTER_W 0x%08x\n", (unsigned)(popcount(JF_FCU_POLICY_FILTER_MASK)));
  printf("BUCKET_W 0x%08x\n", (unsigned)(popcount(JF_FCU_ESC_THRESHOLD_MASK)));
  printf("TIMER_W 0x%08x\n", (unsigned)(popcount(JF_FCU_TIMER_MASK)));
  printf("INDEX_W 0x%08x\n", (unsigned)(popcount(JF_FCU_ENTRY_INDEX_MASK)));
  printf("ATTEMPT_W 0x%08x\n", (unsigned)(popcount(JF_FCU_RB_CFG_LIMIT_MASK)));
  printf("POL_SEV_LSB 0x%08x\n", (unsigned)(JF_FCU_POLICY_SEV_SHIFT));
  printf("POL_PAIR_LSB 0x%08x\n", (unsigned)(JF_FCU_POLICY_PAIR_SHIFT));
  printf("POL_PROFILE_LSB 0x%08x\n", (unsigned)(JF_FCU_POLICY_PROFILE_SHIFT));
  printf("POL_FILTER_LSB 0x%08x\n", (unsigned)(JF_FCU_POLICY_FILTER_SHIFT));
  printf("POL_MODE_BIT 0x%08x\n", (unsigned)(JF_FCU_POLICY_MODE_SHIFT));
  printf("INT_MISMATCH 0x%08x\n", (unsigned)(JF_FCU_INT_MISMATCH_SHIFT));
  printf("INT_CFG_PARITY 0x%08x\n", (unsigned)(JF_FCU_INT_CFG_PARITY_SHIFT));
  printf("INT_INPUT_PARITY 0x%08x\n", (unsigned)(JF_FCU_INT_INPUT_PARITY_SHIFT));
  printf("INT_POLICY_PARITY 0x%08x\n", (unsigned)(JF_FCU_INT_POLICY_PARITY_SHIFT));
  printf("INT_PAIR_PARITY 0x%08x\n", (unsigned)(JF_FCU_INT_PAIR_PARITY_SHIFT));
  printf("INT_LOG_PARITY 0x%08x\n", (unsigned)(JF_FCU_INT_LOG_PARITY_SHIFT));
  printf("INT_VOTE 0x%08x\n", (unsigned)(JF_FCU_INT_VOTE_SHIFT));
  printf("INT_FAULT_SYNC 0x%08x\n", (unsigned)(JF_FCU_INT_FAULT_SYNC_SHIFT));
  printf("INT_ACK_SYNC 0x%08x\n", (unsigned)(JF_FCU_INT_ACK_SYNC_SHIFT));
  printf("NUM_INT 0x%08x\n", (unsigned)(popcount(JF_FCU_INTFAULT_MASK)));
  printf("EV_INTERRUPT 0x%08x\n", (unsigned)(JF_FCU_EV_INTERRUPT_SHIFT));
  printf("EV_RB_DONE 0x%08x\n", (unsigned)(JF_FCU_EV_RB_DONE_SHIFT));
  printf("EV_PAIR_ISOLATED 0x%08x\n", (unsigned)(JF_FCU_EV_PAIR_ISOLATED_SHIFT));
  printf("EV_LOG_NOT_EMPTY 0x%08x\n", (unsigned)(JF_FCU_EV_LOG_NOT_EMPTY_SHIFT));
  printf("EV_LOG_OVERFLOW 0x%08x\n", (unsigned)(JF_FCU_EV_LOG_OVERFLOW_SHIFT));
  printf("EV_LOCK_VIOLATION 0x%08x\n", (unsigned)(JF_FCU_EV_LOCK_VIOLATION_SHIFT));
  printf("EV_RST_DONE 0x%08x\n", (unsigned)(JF_FCU_EV_RST_DONE_SHIFT));
  printf("EV_RST_TIMEOUT 0x%08x\n", (unsigned)(JF_FCU_EV_RST_TIMEOUT_SHIFT));
  printf("EV_INTERNAL 0x%08x\n", (unsigned)(JF_FCU_EV_INTERNAL_SHIFT));
  printf("NUM_EVENTS 0x%08x\n", (unsigned)(popcount(JF_FCU_EVENTS_MASK)));
  printf("PAIR_STATE_W 0x%08x\n", (unsigned)(popcount(JF_FCU_PAIR_FIELD_MASK)));
  printf("PAIR_ACTIVE 0x%08x\n", (unsigned)(JF_FCU_PAIR_ACTIVE));
  printf("PAIR_RB_WAIT 0x%08x\n", (unsigned)(JF_FCU_PAIR_RB_WAIT));
  printf("PAIR_RB_REQ 0x%08x\n", (unsigned)(JF_FCU_PAIR_RB_REQ));
  printf("PAIR_RB_DROP 0x%08x\n", (unsigned)(JF_FCU_PAIR_RB_DROP));
  printf("PAIR_OBSERVE 0x%08x\n", (unsigned)(JF_FCU_PAIR_OBSERVE));
  printf("PAIR_ISOLATED 0x%08x\n", (unsigned)(JF_FCU_PAIR_ISOLATED));
  printf("PAIR_FAILED 0x%08x\n", (unsigned)(JF_FCU_PAIR_FAILED));
  printf("GLOBAL_STATE_W 0x%08x\n", (unsigned)(popcount(JF_FCU_STATE_GLOBAL_MASK)));
  printf("GLOBAL_NORMAL 0x%08x\n", (unsigned)(JF_FCU_GLOBAL_NORMAL));
  printf("GLOBAL_ROLLBACK 0x%08x\n", (unsigned)(JF_FCU_GLOBAL_ROLLBACK));
  printf("GLOBAL_DEGRADED 0x%08x\n", (unsigned)(JF_FCU_GLOBAL_DEGRADED));
  printf("GLOBAL_DEGRADED_ROLLBACK 0x%08x\n", (unsigned)(JF_FCU_GLOBAL_DEGRADED_ROLLBACK));
  printf("GLOBAL_SAFE_FAILURE 0x%08x\n", (unsigned)(JF_FCU_GLOBAL_SAFE_FAILURE));
  printf("RST_STATE_W 0x%08x\n", (unsigned)(popcount(JF_FCU_STATE_RST_MASK)));
  printf("RST_IDLE 0x%08x\n", (unsigned)(JF_FCU_RST_IDLE));
  printf("RST_WAIT_LOW 0x%08x\n", (unsigned)(JF_FCU_RST_WAIT_LOW));
  printf("RST_REQ 0x%08x\n", (unsigned)(JF_FCU_RST_REQ));
  printf("RST_DROP 0x%08x\n", (unsigned)(JF_FCU_RST_DROP));
  printf("RST_DONE 0x%08x\n", (unsigned)(JF_FCU_RST_DONE));

  field("PARAMS_NUM_FAULTS", JF_FCU_PARAMS_NUM_FAULTS_MASK, JF_FCU_PARAMS_NUM_FAULTS_SHIFT);
  field("PARAMS_NUM_PAIRS", JF_FCU_PARAMS_NUM_PAIRS_MASK, JF_FCU_PARAMS_NUM_PAIRS_SHIFT);
  field("PARAMS_LOG_DEPTH", JF_FCU_PARAMS_LOG_DEPTH_MASK, JF_FCU_PARAMS_LOG_DEPTH_SHIFT);
  field("RB_CFG_LIMIT", JF_FCU_RB_CFG_LIMIT_MASK, JF_FCU_RB_CFG_LIMIT_SHIFT);
  field("RB_CFG_SPARES", JF_FCU_RB_CFG_SPARES_MASK, JF_FCU_RB_CFG_SPARES_SHIFT);
  field("ESC_THRESHOLD", JF_FCU_ESC_THRESHOLD_MASK, JF_FCU_ESC_THRESHOLD_SHIFT);
  field("ESC_LEAK", JF_FCU_ESC_LEAK_MASK, JF_FCU_ESC_LEAK_SHIFT);
  field("STATE_RST", JF_FCU_STATE_RST_MASK, JF_FCU_STATE_RST_SHIFT);
  field("STATE_GLOBAL", JF_FCU_STATE_GLOBAL_MASK, JF_FCU_STATE_GLOBAL_SHIFT);
  field("STATE_ISOLATE", JF_FCU_STATE_ISOLATE_MASK, JF_FCU_STATE_ISOLATE_SHIFT);
  field("ENTRY_INDEX", JF_FCU_ENTRY_INDEX_MASK, JF_FCU_ENTRY_INDEX_SHIFT);
  field("ENTRY_SEV", JF_FCU_ENTRY_SEV_MASK, JF_FCU_ENTRY_SEV_SHIFT);
  field("POLICY_SEV", JF_FCU_POLICY_SEV_MASK, JF_FCU_POLICY_SEV_SHIFT);
  field("POLICY_PAIR", JF_FCU_POLICY_PAIR_MASK, JF_FCU_POLICY_PAIR_SHIFT);
  field("POLICY_PROFILE", JF_FCU_POLICY_PROFILE_MASK, JF_FCU_POLICY_PROFILE_SHIFT);
  field("POLICY_FILTER", JF_FCU_POLICY_FILTER_MASK, JF_FCU_POLICY_FILTER_SHIFT);
  field("TIMER", JF_FCU_TIMER_MASK, 0u);
  if (popcount(JF_FCU_ESC_LEAK_MASK) != popcount(JF_FCU_TIMER_MASK)) {
    printf("FIELD_MISMATCH ESC_LEAK_WIDTH 0x%08x\n", JF_FCU_ESC_LEAK_MASK);
  }
  if (popcount(JF_FCU_ENTRY_SEV_MASK) != popcount(JF_FCU_POLICY_SEV_MASK)) {
    printf("FIELD_MISMATCH ENTRY_SEV_WIDTH 0x%08x\n", JF_FCU_ENTRY_SEV_MASK);
  }
  return 0;
}
