#ifndef JF_FCU_REGS_H
#define JF_FCU_REGS_H

/* register byte offsets */
#define JF_FCU_ID                 0x000u
#define JF_FCU_PARAMS             0x004u
#define JF_FCU_CTRL               0x008u
#define JF_FCU_ALARM_TIMEOUT      0x00Cu
#define JF_FCU_ALARM_ACK          0x010u
#define JF_FCU_ERR_CFG            0x014u
#define JF_FCU_ERR_PERIOD         0x018u
#define JF_FCU_ERR_MIN            0x01Cu
#define JF_FCU_ERR_RELEASE        0x020u
#define JF_FCU_RST_TIMEOUT        0x024u
#define JF_FCU_RB_CFG             0x028u
#define JF_FCU_RB_WINDOW          0x02Cu
#define JF_FCU_RB_TIMEOUT         0x030u
#define JF_FCU_TEST               0x034u
#define JF_FCU_LOCK               0x038u
#define JF_FCU_KEY                0x03Cu
#define JF_FCU_ESC_PROF(k)        (0x040u + 4u * (unsigned)(k))
#define JF_FCU_EVENTS             0x050u
#define JF_FCU_EVENT_EN           0x054u
#define JF_FCU_INTFAULT           0x058u
#define JF_FCU_STATE              0x05Cu
#define JF_FCU_PAIR_STATE         0x060u
#define JF_FCU_PAIR_ATTEMPT       0x064u
#define JF_FCU_LOG_STATUS         0x068u
#define JF_FCU_LOG_OVERFLOW       0x06Cu
#define JF_FCU_LOG_HEAD           0x070u
#define JF_FCU_LOG_HEAD_TS_LO     0x074u
#define JF_FCU_LOG_HEAD_TS_HI     0x078u
#define JF_FCU_LOG_POP            0x07Cu
#define JF_FCU_FF_INFO            0x080u
#define JF_FCU_FF_TS_LO           0x084u
#define JF_FCU_FF_TS_HI           0x088u
#define JF_FCU_STATUS(k)          (0x100u + 4u * (unsigned)(k))
#define JF_FCU_INJECT(k)          (0x140u + 4u * (unsigned)(k))
#define JF_FCU_LEVEL(k)           (0x180u + 4u * (unsigned)(k))
#define JF_FCU_POLICY(i)          (0x800u + 4u * (unsigned)(i))

/* STATUS, INJECT and LEVEL words hold 32 faults each */
#define JF_FCU_FAULT_WORD(i)      ((unsigned)(i) / 32u)
#define JF_FCU_FAULT_BIT(i)       (1u << ((unsigned)(i) % 32u))

#define JF_FCU_NUM_PROFILES       4u
#define JF_FCU_MAX_FAULTS         512u
#define JF_FCU_MAX_PAIRS          8u

/* fixed values */
#define JF_FCU_ID_VALUE           0x4A464355u
#define JF_FCU_KEY_FIRST          0x4B455931u
#define JF_FCU_KEY_SECOND         0x4B455932u

/* PARAMS */
#define JF_FCU_PARAMS_NUM_FAULTS_SHIFT 0u
#define JF_FCU_PARAMS_NUM_FAULTS_MASK  0x000003FFu
#define JF_FCU_PARAMS_NUM_PAIRS_SHIFT  16u
#define JF_FCU_PARAMS_NUM_PAIRS_MASK   0x000F0000u
#define JF_FCU_PARAMS_LOG_DEPTH_SHIFT  24u
#define JF_FCU_PARAMS_LOG_DEPTH_MASK   0x7F000000u

/* CTRL */
#define JF_FCU_CTRL_ALARM_EN_SHIFT     0u
#define JF_FCU_CTRL_ALARM_EN           (1u << JF_FCU_CTRL_ALARM_EN_SHIFT)
#define JF_FCU_CTRL_RST_REQ_EN_SHIFT   1u
#define JF_FCU_CTRL_RST_REQ_EN         (1u << JF_FCU_CTRL_RST_REQ_EN_SHIFT)

/* cycle counts of ALARM_TIMEOUT, ERR_PERIOD, ERR_MIN, RST_TIMEOUT, RB_WINDOW and RB_TIMEOUT */
#define JF_FCU_TIMER_MASK              0x00FFFFFFu

/* ERR_CFG */
#define JF_FCU_ERR_CFG_MODE            (1u << 0)
#define JF_FCU_ERR_MODE_STATIC         0u
#define JF_FCU_ERR_MODE_TOGGLE         1u

/* RB_CFG */
#define JF_FCU_RB_CFG_LIMIT_SHIFT      0u
#define JF_FCU_RB_CFG_LIMIT_MASK       0x00000007u
#define JF_FCU_RB_CFG_SPARES_SHIFT     4u
#define JF_FCU_RB_CFG_SPARES_MASK      0x00000070u
#define JF_FCU_RB_WINDOW_MIN           32u

/* TEST */
#define JF_FCU_TEST_MISMATCH_SHIFT     0u
#define JF_FCU_TEST_MISMATCH           (1u << JF_FCU_TEST_MISMATCH_SHIFT)
#define JF_FCU_TEST_PARITY_SHIFT       1u
#define JF_FCU_TEST_PARITY             (1u << JF_FCU_TEST_PARITY_SHIFT)

/* LOCK */
#define JF_FCU_LOCK_SET                (1u << 0)

/* ESC_PROFk */
#define JF_FCU_ESC_THRESHOLD_SHIFT     0u
#define JF_FCU_ESC_THRESHOLD_MASK      0x0000000Fu
#define JF_FCU_ESC_LEAK_SHIFT          8u
#define JF_FCU_ESC_LEAK_MASK           0xFFFFFF00u

/* EVENTS and EVENT_EN */
#define JF_FCU_EV_INTERRUPT_SHIFT      0u
#define JF_FCU_EV_RB_DONE_SHIFT        1u
#define JF_FCU_EV_PAIR_ISOLATED_SHIFT  2u
#define JF_FCU_EV_LOG_NOT_EMPTY_SHIFT  3u
#define JF_FCU_EV_LOG_OVERFLOW_SHIFT   4u
#define JF_FCU_EV_LOCK_VIOLATION_SHIFT 5u
#define JF_FCU_EV_RST_DONE_SHIFT       6u
#define JF_FCU_EV_RST_TIMEOUT_SHIFT    7u
#define JF_FCU_EV_INTERNAL_SHIFT       8u
#define JF_FCU_EV_INTERRUPT            (1u << JF_FCU_EV_INTERRUPT_SHIFT)
#define JF_FCU_EV_RB_DONE              (1u << JF_FCU_EV_RB_DONE_SHIFT)
#define JF_FCU_EV_PAIR_ISOLATED        (1u << JF_FCU_EV_PAIR_ISOLATED_SHIFT)
#define JF_FCU_EV_LOG_NOT_EMPTY        (1u << JF_FCU_EV_LOG_NOT_EMPTY_SHIFT)
#define JF_FCU_EV_LOG_OVERFLOW         (1u << JF_FCU_EV_LOG_OVERFLOW_SHIFT)
#define JF_FCU_EV_LOCK_VIOLATION       (1u << JF_FCU_EV_LOCK_VIOLATION_SHIFT)
#define JF_FCU_EV_RST_DONE             (1u << JF_FCU_EV_RST_DONE_SHIFT)
#define JF_FCU_EV_RST_TIMEOUT          (1u << JF_FCU_EV_RST_TIMEOUT_SHIFT)
#define JF_FCU_EV_INTERNAL             (1u << JF_FCU_EV_INTERNAL_SHIFT)
#define JF_FCU_EVENTS_MASK             0x000001FFu

/* INTFAULT, and the log index of internal fault b is NUM_FAULTS + b */
#define JF_FCU_INT_MISMATCH_SHIFT      0u
#define JF_FCU_INT_CFG_PARITY_SHIFT    1u
#define JF_FCU_INT_INPUT_PARITY_SHIFT  2u
#define JF_FCU_INT_POLICY_PARITY_SHIFT 3u
#define JF_FCU_INT_PAIR_PARITY_SHIFT   4u
#define JF_FCU_INT_LOG_PARITY_SHIFT    5u
#define JF_FCU_INT_VOTE_SHIFT          6u
#define JF_FCU_INT_FAULT_SYNC_SHIFT    7u
#define JF_FCU_INT_ACK_SYNC_SHIFT      8u
#define JF_FCU_INT_RST_SYNC_SHIFT      9u
#define JF_FCU_INT_MISMATCH            (1u << JF_FCU_INT_MISMATCH_SHIFT)
#define JF_FCU_INT_CFG_PARITY          (1u << JF_FCU_INT_CFG_PARITY_SHIFT)
#define JF_FCU_INT_INPUT_PARITY        (1u << JF_FCU_INT_INPUT_PARITY_SHIFT)
#define JF_FCU_INT_POLICY_PARITY       (1u << JF_FCU_INT_POLICY_PARITY_SHIFT)
#define JF_FCU_INT_PAIR_PARITY         (1u << JF_FCU_INT_PAIR_PARITY_SHIFT)
#define JF_FCU_INT_LOG_PARITY          (1u << JF_FCU_INT_LOG_PARITY_SHIFT)
#define JF_FCU_INT_VOTE                (1u << JF_FCU_INT_VOTE_SHIFT)
#define JF_FCU_INT_FAULT_SYNC          (1u << JF_FCU_INT_FAULT_SYNC_SHIFT)
#define JF_FCU_INT_ACK_SYNC            (1u << JF_FCU_INT_ACK_SYNC_SHIFT)
#define JF_FCU_INT_RST_SYNC            (1u << JF_FCU_INT_RST_SYNC_SHIFT)
#define JF_FCU_INTFAULT_MASK           0x000003FFu

/* STATE */
#define JF_FCU_STATE_FATAL_SHIFT       0u
#define JF_FCU_STATE_ASSERTED_SHIFT    1u
#define JF_FCU_STATE_PIN_SHIFT         2u
#define JF_FCU_STATE_RELEASE_SHIFT     3u
#define JF_FCU_STATE_ACK_SEEN_SHIFT    4u
#define JF_FCU_STATE_ARMED_SHIFT       5u
#define JF_FCU_STATE_PENDING_SHIFT     6u
#define JF_FCU_STATE_FATAL             (1u << JF_FCU_STATE_FATAL_SHIFT)
#define JF_FCU_STATE_ASSERTED          (1u << JF_FCU_STATE_ASSERTED_SHIFT)
#define JF_FCU_STATE_PIN               (1u << JF_FCU_STATE_PIN_SHIFT)
#define JF_FCU_STATE_RELEASE           (1u << JF_FCU_STATE_RELEASE_SHIFT)
#define JF_FCU_STATE_ACK_SEEN          (1u << JF_FCU_STATE_ACK_SEEN_SHIFT)
#define JF_FCU_STATE_ARMED             (1u << JF_FCU_STATE_ARMED_SHIFT)
#define JF_FCU_STATE_PENDING           (1u << JF_FCU_STATE_PENDING_SHIFT)
#define JF_FCU_STATE_RST_SHIFT         8u
#define JF_FCU_STATE_RST_MASK          0x00000700u
#define JF_FCU_STATE_GLOBAL_SHIFT      12u
#define JF_FCU_STATE_GLOBAL_MASK       0x00007000u
#define JF_FCU_STATE_ISOLATE_SHIFT     16u
#define JF_FCU_STATE_ISOLATE_MASK      0x00FF0000u

/* PAIR_STATE and PAIR_ATTEMPT, one nibble per pair */
#define JF_FCU_PAIR_SHIFT(p)           (4u * (unsigned)(p))
#define JF_FCU_PAIR_FIELD_MASK         0x7u

/* LOG_STATUS */
#define JF_FCU_LOG_COUNT_MASK          0x0000007Fu

/* LOG_HEAD and FF_INFO */
#define JF_FCU_ENTRY_INDEX_SHIFT       0u
#define JF_FCU_ENTRY_INDEX_MASK        0x000003FFu
#define JF_FCU_ENTRY_SEV_SHIFT         16u
#define JF_FCU_ENTRY_SEV_MASK          0x00030000u
#define JF_FCU_ENTRY_ESC_SHIFT         20u
#define JF_FCU_ENTRY_ESC               (1u << JF_FCU_ENTRY_ESC_SHIFT)
#define JF_FCU_ENTRY_VALID_SHIFT       31u
#define JF_FCU_ENTRY_VALID             (1u << JF_FCU_ENTRY_VALID_SHIFT)

/* POLICYi */
#define JF_FCU_POLICY_SEV_SHIFT        0u
#define JF_FCU_POLICY_SEV_MASK         0x00000003u
#define JF_FCU_POLICY_PAIR_SHIFT       4u
#define JF_FCU_POLICY_PAIR_MASK        0x00000070u
#define JF_FCU_POLICY_PROFILE_SHIFT    8u
#define JF_FCU_POLICY_PROFILE_MASK     0x00000300u
#define JF_FCU_POLICY_FILTER_SHIFT     12u
#define JF_FCU_POLICY_FILTER_MASK      0x0000F000u
#define JF_FCU_POLICY_MODE_SHIFT       16u
#define JF_FCU_POLICY_MODE_LEVEL       (1u << JF_FCU_POLICY_MODE_SHIFT)

#define JF_FCU_POLICY_WORD(sev, pair, profile, filter, level)                          \
  ((((unsigned)(sev) << JF_FCU_POLICY_SEV_SHIFT) & JF_FCU_POLICY_SEV_MASK) |           \
   (((unsigned)(pair) << JF_FCU_POLICY_PAIR_SHIFT) & JF_FCU_POLICY_PAIR_MASK) |        \
   (((unsigned)(profile) << JF_FCU_POLICY_PROFILE_SHIFT) & JF_FCU_POLICY_PROFILE_MASK) | \
   (((unsigned)(filter) << JF_FCU_POLICY_FILTER_SHIFT) & JF_FCU_POLICY_FILTER_MASK) |  \
   ((level) ? JF_FCU_POLICY_MODE_LEVEL : 0u))

/* severities */
#define JF_FCU_SEV_IGNORE              0u
#define JF_FCU_SEV_INTERRUPT           1u
#define JF_FCU_SEV_RECOVERABLE         2u
#define JF_FCU_SEV_FATAL               3u

/* PAIR_STATE codes */
#define JF_FCU_PAIR_ACTIVE             0u
#define JF_FCU_PAIR_RB_WAIT            1u
#define JF_FCU_PAIR_RB_REQ             2u
#define JF_FCU_PAIR_RB_DROP            3u
#define JF_FCU_PAIR_OBSERVE            4u
#define JF_FCU_PAIR_ISOLATED           5u
#define JF_FCU_PAIR_FAILED             6u

/* STATE.GLOBAL codes */
#define JF_FCU_GLOBAL_NORMAL           0u
#define JF_FCU_GLOBAL_ROLLBACK         1u
#define JF_FCU_GLOBAL_DEGRADED         2u
#define JF_FCU_GLOBAL_DEGRADED_ROLLBACK 3u
#define JF_FCU_GLOBAL_SAFE_FAILURE     4u

/* STATE.RST reset handshake codes */
#define JF_FCU_RST_IDLE                0u
#define JF_FCU_RST_WAIT_LOW            1u
#define JF_FCU_RST_REQ                 2u
#define JF_FCU_RST_DROP                3u
#define JF_FCU_RST_DONE                4u

/* reset values */
#define JF_FCU_CTRL_RESET              0x00000000u
#define JF_FCU_ALARM_TIMEOUT_RESET     0x00000400u
#define JF_FCU_ERR_CFG_RESET           0x00000000u
#define JF_FCU_ERR_PERIOD_RESET        0x00000010u
#define JF_FCU_ERR_MIN_RESET           0x00000000u
#define JF_FCU_RST_TIMEOUT_RESET       0x00000400u
#define JF_FCU_RB_CFG_RESET            0x00000003u
#define JF_FCU_RB_WINDOW_RESET         0x00000100u
#define JF_FCU_RB_TIMEOUT_RESET        0x00000400u
#define JF_FCU_POLICY_RESET            0x00010003u

#endif
