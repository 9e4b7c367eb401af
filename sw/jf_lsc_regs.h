#ifndef JF_LSC_REGS_H
#define JF_LSC_REGS_H

/* register byte offsets */
#define JF_LSC_ID                      0x000u
#define JF_LSC_PARAMS                  0x004u
#define JF_LSC_CTRL                    0x008u
#define JF_LSC_STATUS                  0x00Cu
#define JF_LSC_BOOT_PC                 0x010u
#define JF_LSC_DEV0_BASE               0x014u
#define JF_LSC_DEV0_MASK               0x018u
#define JF_LSC_DEV1_BASE               0x01Cu
#define JF_LSC_DEV1_MASK               0x020u
#define JF_LSC_SYNDROME                0x024u
#define JF_LSC_MISMATCH_CYCLE_LO       0x028u
#define JF_LSC_MISMATCH_CYCLE_HI       0x02Cu
#define JF_LSC_MISMATCH_COUNT          0x030u
#define JF_LSC_ECC_CORRECTED           0x034u
#define JF_LSC_BUS_ERROR               0x038u
#define JF_LSC_SELFTEST                0x03Cu
#define JF_LSC_IRQ_ENABLE              0x040u
#define JF_LSC_IRQ_STATUS              0x044u
#define JF_LSC_CYCLE_LO                0x048u
#define JF_LSC_CYCLE_HI                0x04Cu

/* device region r */
#define JF_LSC_DEV_BASE(r)             (0x014u + 8u * (unsigned)(r))
#define JF_LSC_DEV_MASK(r)             (0x018u + 8u * (unsigned)(r))
#define JF_LSC_NUM_DEV_REGIONS         2u

/* fixed values */
#define JF_LSC_ID_VALUE                0x4A464C53u

/* PARAMS */
#define JF_LSC_PARAMS_LAG_SHIFT         0u
#define JF_LSC_PARAMS_LAG_MASK          0x0000000Fu
#define JF_LSC_PARAMS_MAX_READS_SHIFT   4u
#define JF_LSC_PARAMS_MAX_READS_MASK    0x000000F0u
#define JF_LSC_PARAMS_STORE_DEPTH_SHIFT 8u
#define JF_LSC_PARAMS_STORE_DEPTH_MASK  0x00001F00u
#define JF_LSC_PARAMS_RETIRE_DIST_SHIFT 13u
#define JF_LSC_PARAMS_RETIRE_DIST_MASK  0x0000E000u
#define JF_LSC_PARAMS_STATE_WORDS_SHIFT 16u
#define JF_LSC_PARAMS_STATE_WORDS_MASK  0x007F0000u

/* CTRL, RUN reads 1 in every state but STOPPED */
#define JF_LSC_CTRL_RUN_SHIFT          0u
#define JF_LSC_CTRL_RUN                (1u << JF_LSC_CTRL_RUN_SHIFT)
#define JF_LSC_CTRL_SCRUB_EN_SHIFT     1u
#define JF_LSC_CTRL_SCRUB_EN           (1u << JF_LSC_CTRL_SCRUB_EN_SHIFT)

/* STATUS */
#define JF_LSC_STATUS_STATE_SHIFT      0u
#define JF_LSC_STATUS_STATE_MASK       0x00000007u
#define JF_LSC_STATUS_CAUSE_SHIFT      8u
#define JF_LSC_STATUS_CAUSE_MASK       0x00000F00u
#define JF_LSC_STATUS_REPLAY_SHIFT     16u
#define JF_LSC_STATUS_REPLAY           (1u << JF_LSC_STATUS_REPLAY_SHIFT)
#define JF_LSC_STATUS_HOLD_SHIFT       17u
#define JF_LSC_STATUS_HOLD             (1u << JF_LSC_STATUS_HOLD_SHIFT)
#define JF_LSC_STATUS_CAUSE_HI_SHIFT   24u
#define JF_LSC_STATUS_CAUSE_HI_MASK    0xFF000000u

/* STATUS.STATE codes */
#define JF_LSC_STATE_STOPPED           0u
#define JF_LSC_STATE_RUN               1u
#define JF_LSC_STATE_FROZEN            2u
#define JF_LSC_STATE_DRAIN             3u
#define JF_LSC_STATE_RESTORE           4u
#define JF_LSC_STATE_ACKED             5u
#define JF_LSC_STATE_ISOLATED          6u
#define JF_LSC_STATE_FAILED            7u

/* STATUS.CAUSE bits, one per fatal cause */
#define JF_LSC_CAUSE_ECC_SHIFT          0u
#define JF_LSC_CAUSE_QUEUE_PARITY_SHIFT 1u
#define JF_LSC_CAUSE_STATE_PARITY_SHIFT 2u
#define JF_LSC_CAUSE_REPLAY_SHIFT       3u
#define JF_LSC_CAUSE_ECC                (1u << JF_LSC_CAUSE_ECC_SHIFT)
#define JF_LSC_CAUSE_QUEUE_PARITY       (1u << JF_LSC_CAUSE_QUEUE_PARITY_SHIFT)
#define JF_LSC_CAUSE_STATE_PARITY       (1u << JF_LSC_CAUSE_STATE_PARITY_SHIFT)
#define JF_LSC_CAUSE_REPLAY             (1u << JF_LSC_CAUSE_REPLAY_SHIFT)

/* STATUS.CAUSE_HI bits, fatal causes 4 to 11 */
#define JF_LSC_CAUSE_HI_RESET_SYNC_SHIFT     0u
#define JF_LSC_CAUSE_HI_QUEUE_CONTROL_SHIFT  1u
#define JF_LSC_CAUSE_HI_REQUEST_PARITY_SHIFT 2u
#define JF_LSC_CAUSE_HI_PORT_PARITY_SHIFT    3u
#define JF_LSC_CAUSE_HI_READ_PARITY_SHIFT    4u
#define JF_LSC_CAUSE_HI_CONFIG_PARITY_SHIFT  5u
#define JF_LSC_CAUSE_HI_RESTORE_PARITY_SHIFT 6u
#define JF_LSC_CAUSE_HI_CONTROL_PARITY_SHIFT 7u
#define JF_LSC_CAUSE_HI_RESET_SYNC           (1u << JF_LSC_CAUSE_HI_RESET_SYNC_SHIFT)
#define JF_LSC_CAUSE_HI_QUEUE_CONTROL        (1u << JF_LSC_CAUSE_HI_QUEUE_CONTROL_SHIFT)
#define JF_LSC_CAUSE_HI_REQUEST_PARITY       (1u << JF_LSC_CAUSE_HI_REQUEST_PARITY_SHIFT)
#define JF_LSC_CAUSE_HI_PORT_PARITY          (1u << JF_LSC_CAUSE_HI_PORT_PARITY_SHIFT)
#define JF_LSC_CAUSE_HI_READ_PARITY          (1u << JF_LSC_CAUSE_HI_READ_PARITY_SHIFT)
#define JF_LSC_CAUSE_HI_CONFIG_PARITY        (1u << JF_LSC_CAUSE_HI_CONFIG_PARITY_SHIFT)
#define JF_LSC_CAUSE_HI_RESTORE_PARITY       (1u << JF_LSC_CAUSE_HI_RESTORE_PARITY_SHIFT)
#define JF_LSC_CAUSE_HI_CONTROL_PARITY       (1u << JF_LSC_CAUSE_HI_CONTROL_PARITY_SHIFT)

/* SYNDROME, one flag per 32-bit compare group, up to 9 groups */
#define JF_LSC_SYNDROME_GROUP(g)       (1u << (unsigned)(g))
#define JF_LSC_SYNDROME_GROUPS_MASK    0x000001FFu
#define JF_LSC_SYNDROME_VALID_SHIFT    31u
#define JF_LSC_SYNDROME_VALID          (1u << JF_LSC_SYNDROME_VALID_SHIFT)

/* BUS_ERROR */
#define JF_LSC_BUS_ERROR_WRITE_SHIFT   0u
#define JF_LSC_BUS_ERROR_WRITE         (1u << JF_LSC_BUS_ERROR_WRITE_SHIFT)

/* SELFTEST, START is write only */
#define JF_LSC_SELFTEST_START_SHIFT    0u
#define JF_LSC_SELFTEST_BUSY_SHIFT     1u
#define JF_LSC_SELFTEST_DONE_SHIFT     2u
#define JF_LSC_SELFTEST_PASS_SHIFT     3u
#define JF_LSC_SELFTEST_START          (1u << JF_LSC_SELFTEST_START_SHIFT)
#define JF_LSC_SELFTEST_BUSY           (1u << JF_LSC_SELFTEST_BUSY_SHIFT)
#define JF_LSC_SELFTEST_DONE           (1u << JF_LSC_SELFTEST_DONE_SHIFT)
#define JF_LSC_SELFTEST_PASS           (1u << JF_LSC_SELFTEST_PASS_SHIFT)

/* IRQ_ENABLE and IRQ_STATUS events */
#define JF_LSC_EV_MISMATCH_SHIFT       0u
#define JF_LSC_EV_FATAL_SHIFT          1u
#define JF_LSC_EV_ISOLATED_SHIFT       2u
#define JF_LSC_EV_BUS_ERROR_SHIFT      3u
#define JF_LSC_EV_ECC_CORRECTED_SHIFT  4u
#define JF_LSC_EV_SELFTEST_DONE_SHIFT  5u
#define JF_LSC_EV_SYNC_ERROR_SHIFT     6u
#define JF_LSC_EV_MISMATCH             (1u << JF_LSC_EV_MISMATCH_SHIFT)
#define JF_LSC_EV_FATAL                (1u << JF_LSC_EV_FATAL_SHIFT)
#define JF_LSC_EV_ISOLATED             (1u << JF_LSC_EV_ISOLATED_SHIFT)
#define JF_LSC_EV_BUS_ERROR            (1u << JF_LSC_EV_BUS_ERROR_SHIFT)
#define JF_LSC_EV_ECC_CORRECTED        (1u << JF_LSC_EV_ECC_CORRECTED_SHIFT)
#define JF_LSC_EV_SELFTEST_DONE        (1u << JF_LSC_EV_SELFTEST_DONE_SHIFT)
#define JF_LSC_EV_SYNC_ERROR           (1u << JF_LSC_EV_SYNC_ERROR_SHIFT)
#define JF_LSC_EVENTS_MASK             0x0000007Fu

/* reset values */
#define JF_LSC_CTRL_RESET              0x00000000u
#define JF_LSC_BOOT_PC_RESET           0x00000000u

#endif
