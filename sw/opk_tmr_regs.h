/* ============================================================================
 * opk_tmr_regs.h  Opunake-TMR register map for software
 * ============================================================================
 */

#ifndef OPK_TMR_REGS_H
#define OPK_TMR_REGS_H

/* Register offsets */
#define OPK_REG_ID                0x000u
#define OPK_REG_MODE              0x004u
#define OPK_REG_STATUS            0x008u
#define OPK_REG_STAGGER           0x00Cu
#define OPK_REG_BUCKET_INC        0x010u
#define OPK_REG_LEAK_PERIOD       0x014u
#define OPK_REG_BUCKET_THRESHOLD  0x018u
#define OPK_REG_PAIR_THRESHOLD    0x01Cu
#define OPK_REG_HANG_TIME         0x020u
#define OPK_REG_EPOCH_LEN         0x024u
#define OPK_REG_SELF_TEST_RATE    0x028u
#define OPK_REG_SIGNAL_MASK       0x02Cu
#define OPK_REG_CONTROL           0x030u
#define OPK_REG_LOCK              0x034u
#define OPK_REG_COUNTER_CLEAR     0x038u
#define OPK_REG_FAULT_STATUS      0x03Cu
#define OPK_REG_FAULT_LOST        0x040u
#define OPK_REG_BUCKET(core)      (0x044u + 4u * (core))
#define OPK_REG_PAIR_BUCKET       0x050u
#define OPK_REG_SELF_TEST(lane)   (0x080u + 4u * (lane))
#define OPK_REG_COUNTER(core, lane) (0x100u + 32u * (core) + 4u * (lane))

/* Reset values */
#define OPK_ID_VALUE              0x4F4B0001u
#define OPK_ID_SMALL_BUILD        (1u << 16)
#define OPK_MODE_RESET            0x0u
#define OPK_STAGGER_RESET         0x2u
#define OPK_BUCKET_INC_RESET      0x10u
#define OPK_LEAK_PERIOD_RESET     0x400u
#define OPK_BUCKET_THRESHOLD_RESET 0x40u
#define OPK_PAIR_THRESHOLD_RESET  0x40u
#define OPK_HANG_TIME_RESET       0x100u
#define OPK_EPOCH_LEN_RESET       0x100u
#define OPK_SELF_TEST_RATE_RESET  0x0u
#define OPK_SIGNAL_MASK_RESET     0x3FEFFu
#define OPK_CONTROL_RESET         0x0u
#define OPK_LOCK_RESET            0x0u

/* MODE register values, and the mode field of STATUS */
#define OPK_MODE_TMR              0x0u
#define OPK_MODE_DUAL             0x1u
#define OPK_MODE_SAFE             0x2u
#define OPK_MODE_MASK             0x3u

/* STATUS fields */
#define OPK_STATUS_MODE_SHIFT     0
#define OPK_STATUS_MODE_MASK      0x3u
#define OPK_STATUS_VOTE_SHIFT     2
#define OPK_STATUS_VOTE_MASK      0x7u
#define OPK_STATUS_RUN_SHIFT      5
#define OPK_STATUS_RUN_MASK       0x7u
#define OPK_STATUS_EXCL_SHIFT     8
#define OPK_STATUS_EXCL_MASK      0x7u
#define OPK_STATUS_PERM_SHIFT     11
#define OPK_STATUS_PERM_MASK      0x7u
#define OPK_STATUS_SAFE           (1u << 14)
#define OPK_STATUS_RESYNC         (1u << 15)
#define OPK_STATUS_ROLLBACK       (1u << 16)
#define OPK_STATUS_REJOIN         (1u << 17)
#define OPK_STATUS_DENY_SHIFT     18
#define OPK_STATUS_DENY_MASK      0x7u
#define OPK_STATUS_LOCK           (1u << 21)

/* Field masks of configuration registers */
#define OPK_STAGGER_MASK          0x3u
#define OPK_BUCKET_INC_MASK       0xFFFFu
#define OPK_LEAK_PERIOD_MASK      0xFFFFu
#define OPK_BUCKET_THRESHOLD_MASK 0xFFFFu
#define OPK_PAIR_THRESHOLD_MASK   0xFFFFu
#define OPK_BUCKET_MASK           0xFFFFu
#define OPK_HANG_TIME_MASK        0xFFFu
#define OPK_EPOCH_LEN_MASK        0x1FFu
#define OPK_SELF_TEST_RATE_MASK   0xFFu
#define OPK_SIGNAL_MASK_MASK      0x7FFFFu
#define OPK_CONTROL_REJOIN_QACTIVE (1u << 0)
#define OPK_LOCK_BIT              (1u << 0)
#define OPK_COUNTER_CLEAR_BIT     (1u << 0)
#define OPK_COUNTER_MASK          0xFFFFu
#define OPK_FAULT_STATUS_MASK     0x7FFFFu
#define OPK_FAULT_LOST_MASK       0xFFFFu
#define OPK_EPOCH_LEN_MIN         1u
#define OPK_EPOCH_LEN_MAX         256u

/* SELF_TEST fields */
#define OPK_SELF_TEST_BIT_SHIFT   0
#define OPK_SELF_TEST_BIT_MASK    0xFFu
#define OPK_SELF_TEST_CORE_SHIFT  8
#define OPK_SELF_TEST_CORE_MASK   0x3u
#define OPK_SELF_TEST_PASSED_SHIFT 16
#define OPK_SELF_TEST_PASSED_MASK 0xFFFFu

/* Voter lanes */
#define OPK_LANE_RET0             0u
#define OPK_LANE_RET1             1u
#define OPK_LANE_AW               2u
#define OPK_LANE_W                3u
#define OPK_LANE_AR               4u
#define OPK_LANE_IACK             5u

/* Fault kinds, also the bits of FAULT_STATUS and SIGNAL_MASK */
#define OPK_FAULT_VALUE           0u
#define OPK_FAULT_LATE            1u
#define OPK_FAULT_AHEAD           2u
#define OPK_FAULT_LONE            3u
#define OPK_FAULT_NO_MAJORITY     4u
#define OPK_FAULT_COMMON_CAUSE    5u
#define OPK_FAULT_TRANSIENT       6u
#define OPK_FAULT_PERMANENT       7u
#define OPK_FAULT_RESYNC_DONE     8u
#define OPK_FAULT_ROLLBACK        9u
#define OPK_FAULT_WATCHDOG        10u
#define OPK_FAULT_ECC_CORR        11u
#define OPK_FAULT_ECC_UNCORR      12u
#define OPK_FAULT_CFG_PARITY      13u
#define OPK_FAULT_SELF_TEST       14u
#define OPK_FAULT_QCH_DENY        15u
#define OPK_FAULT_BUS_ERROR       16u
#define OPK_FAULT_OVERFLOW        17u
#define OPK_FAULT_REJOIN_DONE     18u

/* Fault code fields on the fault collection stream */
#define OPK_CODE_KIND(code)       (((code) >> 13) & 0x1Fu)
#define OPK_CODE_CORE(code)       (((code) >> 11) & 0x3u)
#define OPK_CODE_LANE(code)       (((code) >> 8) & 0x7u)
#define OPK_CODE_FIRST_BIT(code)  ((code) & 0xFFu)

#endif
