#ifndef JF_LBIST_REGS_H
#define JF_LBIST_REGS_H

/* register byte offsets */
#define JF_LBIST_ID                       0x000u
#define JF_LBIST_PARAMS                   0x004u
#define JF_LBIST_CTRL                     0x008u
#define JF_LBIST_SHIFT_CFG                0x00Cu
#define JF_LBIST_CHAIN_LEN                0x010u
#define JF_LBIST_PATTERNS                 0x014u
#define JF_LBIST_SEED                     0x018u
#define JF_LBIST_SIGNATURE_LO             0x01Cu
#define JF_LBIST_SIGNATURE_HI             0x020u
#define JF_LBIST_CHAIN_MASK_LO            0x024u
#define JF_LBIST_CHAIN_MASK_HI            0x028u
#define JF_LBIST_PERIOD                   0x02Cu
#define JF_LBIST_QUIESCE_TIMEOUT          0x030u
#define JF_LBIST_STATUS                   0x034u
#define JF_LBIST_MISR_LO                  0x038u
#define JF_LBIST_MISR_HI                  0x03Cu
#define JF_LBIST_PATTERN_DONE             0x040u
#define JF_LBIST_RUN_COUNT                0x044u
#define JF_LBIST_FAIL_COUNT               0x048u
#define JF_LBIST_MISSED_COUNT             0x04Cu
#define JF_LBIST_EVENT                    0x050u
#define JF_LBIST_IRQ_ENABLE               0x054u
#define JF_LBIST_INTFAULT                 0x058u

/* fixed values */
#define JF_LBIST_ID_VALUE                 0x4A464C42u

/* PARAMS */
#define JF_LBIST_PARAMS_NUM_CHAINS_SHIFT  0u
#define JF_LBIST_PARAMS_NUM_CHAINS_MASK   0x000000FFu
#define JF_LBIST_PARAMS_CHAIN_LEN_W_SHIFT 8u
#define JF_LBIST_PARAMS_CHAIN_LEN_W_MASK  0x0000FF00u
#define JF_LBIST_PARAMS_PATTERN_W_SHIFT   16u
#define JF_LBIST_PARAMS_PATTERN_W_MASK    0x00FF0000u

/* CTRL, START and ABORT are write only and read 0 */
#define JF_LBIST_CTRL_START_SHIFT         0u
#define JF_LBIST_CTRL_START               (1u << JF_LBIST_CTRL_START_SHIFT)
#define JF_LBIST_CTRL_ABORT_SHIFT         1u
#define JF_LBIST_CTRL_ABORT               (1u << JF_LBIST_CTRL_ABORT_SHIFT)
#define JF_LBIST_CTRL_PERIODIC_SHIFT      2u
#define JF_LBIST_CTRL_PERIODIC            (1u << JF_LBIST_CTRL_PERIODIC_SHIFT)
#define JF_LBIST_CTRL_LOCK_SHIFT          3u
#define JF_LBIST_CTRL_LOCK                (1u << JF_LBIST_CTRL_LOCK_SHIFT)

/* SHIFT_CFG */
#define JF_LBIST_SHIFT_CFG_DIV_SHIFT      0u
#define JF_LBIST_SHIFT_CFG_DIV_MASK       0x0000001Fu
#define JF_LBIST_SHIFT_CFG_SETTLE_SHIFT   8u
#define JF_LBIST_SHIFT_CFG_SETTLE_MASK    0x00000F00u
#define JF_LBIST_SHIFT_CFG_CAPTURE_SHIFT  16u
#define JF_LBIST_SHIFT_CFG_CAPTURE_MASK   0x00070000u
#define JF_LBIST_SHIFT_CFG_VALUE(div, settle, capture) \
  ((((unsigned)(div) << JF_LBIST_SHIFT_CFG_DIV_SHIFT) & JF_LBIST_SHIFT_CFG_DIV_MASK) | \
   (((unsigned)(settle) << JF_LBIST_SHIFT_CFG_SETTLE_SHIFT) & JF_LBIST_SHIFT_CFG_SETTLE_MASK) | \
   (((unsigned)(capture) << JF_LBIST_SHIFT_CFG_CAPTURE_SHIFT) & JF_LBIST_SHIFT_CFG_CAPTURE_MASK))

/* accepted field values, others are refused with a bus error */
#define JF_LBIST_SHIFT_DIV_MIN            2u
#define JF_LBIST_SHIFT_DIV_MAX            16u
#define JF_LBIST_SE_SETTLE_MIN            1u
#define JF_LBIST_CAPTURE_MIN              1u
#define JF_LBIST_CAPTURE_MAX              4u

/* QUIESCE_TIMEOUT */
#define JF_LBIST_QUIESCE_TIMEOUT_MASK     0x00FFFFFFu

/* STATUS */
#define JF_LBIST_STATUS_STATE_SHIFT       0u
#define JF_LBIST_STATUS_STATE_MASK        0x00000007u
#define JF_LBIST_STATUS_BUSY_SHIFT        4u
#define JF_LBIST_STATUS_BUSY              (1u << JF_LBIST_STATUS_BUSY_SHIFT)
#define JF_LBIST_STATUS_OUTCOME_SHIFT     8u
#define JF_LBIST_STATUS_OUTCOME_MASK      0x00000700u
#define JF_LBIST_STATUS_LOCKED_SHIFT      12u
#define JF_LBIST_STATUS_LOCKED            (1u << JF_LBIST_STATUS_LOCKED_SHIFT)

/* STATUS.STATE codes */
#define JF_LBIST_STATE_IDLE               0u
#define JF_LBIST_STATE_REQUEST            1u
#define JF_LBIST_STATE_SETUP              2u
#define JF_LBIST_STATE_TEST               3u
#define JF_LBIST_STATE_COMPARE            4u
#define JF_LBIST_STATE_RESET              5u
#define JF_LBIST_STATE_RELEASE            6u

/* STATUS.OUTCOME codes, of the last session */
#define JF_LBIST_OUTCOME_NONE             0u
#define JF_LBIST_OUTCOME_PASS             1u
#define JF_LBIST_OUTCOME_FAIL             2u
#define JF_LBIST_OUTCOME_TIMEOUT          3u
#define JF_LBIST_OUTCOME_ABORTED          4u

/* RUN_COUNT, FAIL_COUNT and MISSED_COUNT saturate at the mask */
#define JF_LBIST_COUNT_MASK               0x0000FFFFu

/* EVENT and IRQ_ENABLE */
#define JF_LBIST_EV_DONE_SHIFT            0u
#define JF_LBIST_EV_FAIL_SHIFT            1u
#define JF_LBIST_EV_TIMEOUT_SHIFT         2u
#define JF_LBIST_EV_ERROR_SHIFT           3u
#define JF_LBIST_EV_DONE                  (1u << JF_LBIST_EV_DONE_SHIFT)
#define JF_LBIST_EV_FAIL                  (1u << JF_LBIST_EV_FAIL_SHIFT)
#define JF_LBIST_EV_TIMEOUT               (1u << JF_LBIST_EV_TIMEOUT_SHIFT)
#define JF_LBIST_EV_ERROR                 (1u << JF_LBIST_EV_ERROR_SHIFT)
#define JF_LBIST_EVENTS_MASK              0x0000000Fu

/* INTFAULT */
#define JF_LBIST_INT_CFG_PARITY_SHIFT     0u
#define JF_LBIST_INT_STATE_PARITY_SHIFT   1u
#define JF_LBIST_INT_ACK_SYNC_SHIFT       2u
#define JF_LBIST_INT_RESET_SYNC_SHIFT     3u
#define JF_LBIST_INT_CFG_PARITY           (1u << JF_LBIST_INT_CFG_PARITY_SHIFT)
#define JF_LBIST_INT_STATE_PARITY         (1u << JF_LBIST_INT_STATE_PARITY_SHIFT)
#define JF_LBIST_INT_ACK_SYNC             (1u << JF_LBIST_INT_ACK_SYNC_SHIFT)
#define JF_LBIST_INT_RESET_SYNC           (1u << JF_LBIST_INT_RESET_SYNC_SHIFT)
#define JF_LBIST_INTFAULT_MASK            0x0000000Fu

/* reset values */
#define JF_LBIST_SHIFT_CFG_RESET          0x00020102u
#define JF_LBIST_CHAIN_LEN_RESET          0x00000001u
#define JF_LBIST_PATTERNS_RESET           0x00000001u
#define JF_LBIST_SEED_RESET               0x00000001u
#define JF_LBIST_QUIESCE_TIMEOUT_RESET    0x00000400u

#endif
