/* Darter-DFE register map */
#ifndef DR_REGS_H
#define DR_REGS_H

/* Global control and status */
#define DR_ID                        0x00000u
#define DR_ID_VALUE                  0x44524645u
#define DR_BUILD                     0x00004u
#define DR_BUILD_PATHS_SHIFT         0
#define DR_BUILD_PATHS_MASK          0x0000000Fu
#define DR_BUILD_CARRIERS_SHIFT      4
#define DR_BUILD_CARRIERS_MASK       0x000000F0u
#define DR_BUILD_GENERATORS_SHIFT    8
#define DR_BUILD_GENERATORS_MASK     0x00000F00u
#define DR_BUILD_BRANCHES_SHIFT      12
#define DR_BUILD_BRANCHES_MASK       0x0000F000u

#define DR_CTRL                      0x00008u
#define DR_CTRL_COMMIT_ARM           0x00000001u

#define DR_STATUS                    0x0000Cu
#define DR_STATUS_COMMIT_ARMED       0x00000001u
#define DR_STATUS_COMMIT_TAKEN       0x00000002u
#define DR_STATUS_SYNCHRONIZED       0x00000004u
#define DR_STATUS_EPOCH              0x00000008u
#define DR_STATUS_BUILD_BUSY_SHIFT   4
#define DR_STATUS_BUILD_BUSY_MASK    0x00000FF0u

#define DR_IRQ_STATUS                0x00010u
#define DR_IRQ_ENABLE                0x00014u
#define DR_IRQ_PROTECT_SHIFT         0
#define DR_IRQ_PROTECT_MASK          0x000000FFu
#define DR_IRQ_COMMIT_APPLIED        0x00000100u
#define DR_IRQ_COMMIT_DEFERRED       0x00000200u
#define DR_IRQ_TABLE_LATE            0x00000400u
#define DR_IRQ_STROBE_MISMATCH       0x00000800u
#define DR_IRQ_STROBE_MISSING        0x00001000u
#define DR_IRQ_ADAPT_SHIFT           16
#define DR_IRQ_ADAPT_MASK            0x00FF0000u
#define DR_IRQ_DIVERGED              0x00010000u
#define DR_IRQ_IDENTITY_RELOAD       0x00020000u
#define DR_IRQ_SOLVE_FAILED          0x00040000u
#define DR_IRQ_RETRIES_EXHAUSTED     0x00080000u
#define DR_IRQ_CONVERGED             0x00100000u
#define DR_IRQ_ITER_DONE             0x00200000u
#define DR_IRQ_CAP_REJECTED          0x00400000u
#define DR_IRQ_ROLLED_BACK           0x00800000u

#define DR_EVENT_STATUS              0x00018u
#define DR_EVENT_COMMIT_DEFERRED     0x00000001u
#define DR_EVENT_TABLE_LATE          0x00000002u
#define DR_EVENT_STROBE_MISMATCH     0x00000004u
#define DR_EVENT_STROBE_MISSING      0x00000008u

#define DR_PATH_ENABLE               0x0001Cu
#define DR_PATH_ENABLE_MASK          0x000000FFu

/* Pair k is paths 2k (band A) and 2k + 1 (band B), shadowed */
#define DR_PAIR_CTRL                 0x00020u
#define DR_PAIR_CTRL_MASK            0x0000000Fu
#define DR_PAIR_CTRL_PAIR(k)         (1u << (k))
#define DR_PAIRS                     4

/* TDD window table, all shadowed, times in cycles of DAC time */
#define DR_TDD_FRAME_LENGTH          0x00100u
#define DR_TDD_PERIOD                0x00104u
#define DR_TDD_TIME_MASK             0x003FFFFFu
#define DR_TDD_RAMP                  0x00108u
#define DR_TDD_RAMP_LOG2_MASK        0x0000000Fu
#define DR_WIN_START(w)              (0x00110u + 8u * (w))
#define DR_WIN_STOP(w)               (0x00114u + 8u * (w))
#define DR_WIN_START_ENABLE          0x80000000u
#define DR_WINDOWS                   4

/* Path blocks */
#define DR_PATH_BASE(p)              (0x01000u + 0x1000u * (p))

#define DR_PATH_CTRL                 0x000u
#define DR_PATH_CTRL_DPD_ENABLE      0x00000001u
#define DR_PATH_CTRL_CFR_STAGES_SHIFT 1
#define DR_PATH_CTRL_CFR_STAGES_MASK 0x00000006u
#define DR_PATH_CTRL_NCO_SYNC_ENABLE 0x00000010u
#define DR_PATH_CTRL_NCO_SYNC_PATH_SHIFT 5
#define DR_PATH_CTRL_NCO_SYNC_PATH_MASK 0x000000E0u

#define DR_CAR_CFG(c)                (0x010u + 0x10u * (c))
#define DR_CAR_CFG_ENABLE            0x00000001u
#define DR_CAR_CFG_RATE_SHIFT        1
#define DR_CAR_CFG_RATE_MASK         0x00000006u
#define DR_CAR_CFG_RATE_122M88       0u
#define DR_CAR_CFG_RATE_61M44        1u
#define DR_CAR_CFG_RATE_30M72        2u
#define DR_CAR_CFG_GAIN_SHIFT        16
#define DR_CAR_CFG_GAIN_MASK         0xFFFF0000u
#define DR_CAR_NCO(c)                (0x014u + 0x10u * (c))

#define DR_CFR_CFG(s)                (0x050u + 4u * (s))
#define DR_CFR_CFG_THRESHOLD_SHIFT   0
#define DR_CFR_CFG_THRESHOLD_MASK    0x0000FFFFu
#define DR_CFR_CFG_HALF_WINDOW_SHIFT 16
#define DR_CFR_CFG_HALF_WINDOW_MASK  0x003F0000u
#define DR_CLIP_CFG                  0x058u
#define DR_CLIP_CFG_THRESHOLD_MASK   0x0000FFFFu

#define DR_TX_GAIN                   0x060u
#define DR_TX_GAIN_GAIN_SHIFT        0
#define DR_TX_GAIN_GAIN_MASK         0x0000FFFFu
#define DR_TX_GAIN_BACKOFF_SHIFT     16
#define DR_TX_GAIN_BACKOFF_MASK      0xFFFF0000u
#define DR_PROTECT_THRESHOLD         0x064u
#define DR_METER_CFG                 0x068u
#define DR_METER_CFG_LOG2_MASK       0x0000000Fu

#define DR_PATH_STATUS               0x080u
#define DR_PATH_STATUS_ACTIVE_BANK   0x00000001u
#define DR_PATH_STATUS_BANK_VALID_SHIFT 1
#define DR_PATH_STATUS_BANK_VALID_MASK 0x00000006u
#define DR_PATH_STATUS_BANK_PENDING_SHIFT 3
#define DR_PATH_STATUS_BANK_PENDING_MASK 0x00000018u
#define DR_PATH_STATUS_PROTECT       0x00000020u
#define DR_PATH_STATUS_PULSE_VALID_SHIFT 6
#define DR_PATH_STATUS_PULSE_VALID_MASK 0x000000C0u
#define DR_PATH_STATUS_PAIR          0x00000100u

#define DR_PATH_CMD                  0x084u
#define DR_PATH_CMD_PROTECT_CLEAR    0x00000001u

#define DR_LUT_ADDR                  0x090u
#define DR_LUT_ADDR_BIN_SHIFT        0
#define DR_LUT_ADDR_BIN_MASK         0x0000007Fu
#define DR_LUT_ADDR_BRANCH_SHIFT     8
#define DR_LUT_ADDR_BRANCH_MASK      0x00000700u
#define DR_LUT_ADDR_BANK             0x00001000u
#define DR_LUT_DATA                  0x094u
#define DR_LUT_DATA_I_MASK           0x0000FFFFu
#define DR_LUT_DATA_Q_SHIFT          16
#define DR_LUT_DATA_Q_MASK           0xFFFF0000u

#define DR_STRUCT_SAMPLE_DELAY       0x098u
#define DR_STRUCT_BIN_DELAY          0x09Cu
#define DR_STRUCT_DELAY_SHIFT(k)     (4u * (k))
#define DR_STRUCT_DELAY_MASK(k)      (0xFu << (4u * (k)))
#define DR_STRUCT_WRITE              0x0A0u
#define DR_STRUCT_WRITE_ENABLE_MASK  0x000000FFu
#define DR_STRUCT_WRITE_BANK         0x00000100u

#define DR_DPD_COMMIT                0x0A4u
#define DR_DPD_COMMIT_BANK           0x00000001u
#define DR_DPD_COMMIT_AT_STROBE      0x00000002u
#define DR_DPD_REFUSED               0x0A8u
#define DR_DPD_REFUSED_LUT           0x00000001u
#define DR_DPD_REFUSED_STRUCT        0x00000002u
#define DR_DPD_REFUSED_COMMIT        0x00000004u

/* Index source of branch k, sent with STRUCT_WRITE */
#define DR_STRUCT_SOURCE             0x0ACu
#define DR_STRUCT_SOURCE_SHIFT(k)    (2u * (k))
#define DR_STRUCT_SOURCE_MASK(k)     (0x3u << (2u * (k)))
#define DR_SOURCE_OWN                0u
#define DR_SOURCE_PARTNER            1u
#define DR_SOURCE_JOINT              2u

/* Counters, read clears */
#define DR_CNT_UNDERFLOW(c)          (0x100u + 4u * (c))
#define DR_CNT_COMBINER_SAT          0x110u
#define DR_CNT_CFR_DROPPED(s)        (0x114u + 4u * (s))
#define DR_CNT_DPD_SAT               0x11Cu
#define DR_CNT_TX_SAT                0x120u
#define DR_CNT_PROTECT               0x124u

#define DR_METER_AVG                 0x140u
#define DR_METER_PEAK                0x144u

/* Adaptation engine, floats in the solver format (sign, 8-bit exponent, 23-bit fraction) */
#define DR_ADAPT_BASE                0x09000u

#define DR_ADAPT_CTRL                0x09000u
#define DR_ADAPT_CTRL_LOOP_ENABLE    0x00000001u
#define DR_ADAPT_CTRL_PATH_SHIFT     8
#define DR_ADAPT_CTRL_PATH_MASK      0x0000FF00u

#define DR_ADAPT_STATUS              0x09004u
#define DR_ADAPT_STATUS_BUSY         0x00000001u
#define DR_ADAPT_STATUS_PATH_SHIFT   1
#define DR_ADAPT_STATUS_PATH_MASK    0x0000000Eu
#define DR_ADAPT_STATUS_PHASE_SHIFT  4
#define DR_ADAPT_STATUS_PHASE_MASK   0x00000070u
#define DR_ADAPT_STATUS_PAIR         0x00000080u
#define DR_ADAPT_STATUS_CONVERGED_SHIFT 8
#define DR_ADAPT_STATUS_CONVERGED_MASK 0x0000FF00u
#define DR_ADAPT_PHASE_IDLE          0u
#define DR_ADAPT_PHASE_SETTLE        1u
#define DR_ADAPT_PHASE_CAPTURE       2u
#define DR_ADAPT_PHASE_ALIGN         3u
#define DR_ADAPT_PHASE_CORRELATE     4u
#define DR_ADAPT_PHASE_SOLVE         5u
#define DR_ADAPT_PHASE_UPDATE        6u

#define DR_ADAPT_STEP                0x09008u
#define DR_SOLVE_RHO                 0x0900Cu
#define DR_SOLVE_FLOOR               0x09010u
#define DR_CAP_LENGTH                0x09014u
#define DR_CAP_LENGTH_LOG2_MASK      0x0000000Fu
#define DR_CAP_TRIGGER               0x09018u
#define DR_CAP_TRIGGER_MASK          0x003FFFFFu
/* Receiver 0, and receiver 1 in DR_CAP_LOOP_DELAY1 */
#define DR_CAP_LOOP_DELAY            0x0901Cu
#define DR_CAP_LOOP_DELAY_MASK       0x000003FFu
#define DR_CAP_POWER_FLOOR           0x09020u
#define DR_CAP_RETRIES               0x09024u
#define DR_CAP_RETRIES_MASK          0x0000000Fu
#define DR_SWITCH_SETTLE             0x09028u
#define DR_SWITCH_SETTLE_MASK        0x0000FFFFu
#define DR_NMSE_MARGIN               0x0902Cu
#define DR_NMSE_CEILING              0x09030u
#define DR_NMSE_TARGET               0x09034u
#define DR_CONVERGE_COUNT            0x09038u
#define DR_CONVERGE_COUNT_MASK       0x000000FFu
#define DR_TRACK_INTERVAL            0x0903Cu
#define DR_SOLVE_CYCLES              0x09040u
#define DR_ITER_CYCLES               0x09044u

#define DR_ADAPT_LAST_REJECT         0x09048u
#define DR_ADAPT_LAST_REJECT_STATUS_MASK 0x0000000Fu
#define DR_ADAPT_LAST_REJECT_PATH_SHIFT 4
#define DR_ADAPT_LAST_REJECT_PATH_MASK 0x00000070u
#define DR_ADAPT_LAST_REJECT_PAIR    0x00000100u
#define DR_CAP_STATUS_OK             0u
#define DR_CAP_STATUS_OVERRANGE      1u
#define DR_CAP_STATUS_OBS_INVALID    2u
#define DR_CAP_STATUS_WINDOW_END     3u
#define DR_CAP_STATUS_PROTECT        4u
#define DR_CAP_STATUS_LOW_POWER      5u
#define DR_CAP_STATUS_GAIN_CHANGE    6u
#define DR_CAP_STATUS_BANK_CHANGE    7u
#define DR_CAP_STATUS_PAIR_CHANGE    8u

#define DR_CAP_LOOP_DELAY1           0x0904Cu
#define DR_PAIR_STATUS               0x09050u
#define DR_PAIR_STATUS_MODE_MASK     0x0000000Fu

/* Engine event counters, read clears, e is the IRQ_STATUS bit minus 16 */
#define DR_CNT_EVENT(e)              (0x09080u + 4u * (e))
#define DR_ADAPT_EVENT_DIVERGED      0
#define DR_ADAPT_EVENT_IDENTITY_RELOAD 1
#define DR_ADAPT_EVENT_SOLVE_FAILED  2
#define DR_ADAPT_EVENT_RETRIES_EXHAUSTED 3
#define DR_ADAPT_EVENT_CONVERGED     4
#define DR_ADAPT_EVENT_ITER_DONE     5
#define DR_ADAPT_EVENT_CAP_REJECTED  6
#define DR_ADAPT_EVENT_ROLLED_BACK   7

/* Engine registers of path p, offsets from DR_ADAPT_PATH_BASE(p) */
#define DR_ADAPT_PATH_BASE(p)        (0x09100u + 0x40u * (p))
#define DR_ADAPT_BRANCH              0x00u
#define DR_ADAPT_BRANCH_MASK         0x000000FFu
#define DR_ADAPT_SAMPLE_DELAY        0x04u
#define DR_ADAPT_BIN_DELAY           0x08u
#define DR_ADAPT_ORDER               0x0Cu
#define DR_ADAPT_FIELD_SHIFT(k)      (4u * (k))
#define DR_ADAPT_FIELD_MASK(k)       (0xFu << (4u * (k)))
#define DR_PATH_NMSE                 0x10u
#define DR_PATH_REF_GAIN             0x14u
#define DR_PATH_ADAPT_STATUS         0x18u
#define DR_PATH_ADAPT_CONVERGED      0x00000001u
#define DR_PATH_ADAPT_GOOD_VALID     0x00000002u
#define DR_PATH_ADAPT_NEWER          0x00000004u
#define DR_PATH_ADAPT_HELD           0x00000008u
#define DR_PATH_ADAPT_SOURCE_SKIP    0x00000010u
#define DR_CNT_ITER                  0x1Cu
#define DR_CNT_DIVERGE               0x20u
#define DR_CNT_CAP_REJECT            0x24u
#define DR_CNT_SOLVE_FAIL            0x28u
#define DR_ADAPT_SOURCE              0x2Cu
#define DR_ADAPT_SOURCE_SHIFT(k)     (2u * (k))
#define DR_ADAPT_SOURCE_MASK(k)      (0x3u << (2u * (k)))
#define DR_CNT_HOLD                  0x30u

/* Software coefficient loads */
#define DR_COEFF_ADDR                0x09400u
#define DR_COEFF_ADDR_INDEX_MASK     0x0000001Fu
#define DR_COEFF_ADDR_PATH_SHIFT     8
#define DR_COEFF_ADDR_PATH_MASK      0x00000700u
#define DR_COEFF_RE                  0x09404u
#define DR_COEFF_IM                  0x09408u
#define DR_COEFF_LOAD                0x0940Cu
#define DR_COEFF_LOAD_WRITE          0x00000001u
#define DR_COEFF_LOAD_APPLY          0x00000002u

/* Receive pages, shadowed except status, interrupts and counters. With
   no receive chains the range reads zero and ignores writes. */
#define DR_RX_BASE(p)                (0x0A000u + 0x100u * (p))

#define DR_RX_CTRL                   0x000u
#define DR_RX_CTRL_ENABLE            0x00000001u
#define DR_RX_CTRL_CONTINUOUS        0x00000002u
#define DR_RX_CTRL_NCO_SYNC_ENABLE   0x00000010u
#define DR_RX_CTRL_NCO_SYNC_PATH_SHIFT 5
#define DR_RX_CTRL_NCO_SYNC_PATH_MASK 0x000000E0u

#define DR_RX_GUARD                  0x004u
#define DR_RX_GUARD_TX_RX_SHIFT      0
#define DR_RX_GUARD_TX_RX_MASK       0x000003FFu
#define DR_RX_GUARD_RX_TX_SHIFT      16
#define DR_RX_GUARD_RX_TX_MASK       0x03FF0000u

/* Signed, -512 to 468, values 469 to 511 act as 468 */
#define DR_RX_OFFSET                 0x008u
#define DR_RX_OFFSET_MASK            0x000003FFu
#define DR_RX_OFFSET_MAX             468

#define DR_RX_CAR_CFG(c)             (0x010u + 0x10u * (c))
#define DR_RX_CAR_NCO(c)             (0x014u + 0x10u * (c))

#define DR_AGC_CTRL                  0x050u
#define DR_AGC_CTRL_MANUAL           0x00000001u
#define DR_AGC_CTRL_MANUAL_CODE_SHIFT 8
#define DR_AGC_CTRL_MANUAL_CODE_MASK 0x00003F00u
#define DR_AGC_CTRL_BLOCK_LOG2_SHIFT 16
#define DR_AGC_CTRL_BLOCK_LOG2_MASK  0x000F0000u
#define DR_AGC_CTRL_LATENCY_SHIFT    24
#define DR_AGC_CTRL_LATENCY_MASK     0xFF000000u
#define DR_AGC_HIGH                  0x054u
#define DR_AGC_LOW                   0x058u
#define DR_AGC_STEP                  0x05Cu
#define DR_AGC_STEP_ATTACK_SHIFT     0
#define DR_AGC_STEP_ATTACK_MASK      0x0000003Fu
#define DR_AGC_STEP_RELEASE_SHIFT    8
#define DR_AGC_STEP_RELEASE_MASK     0x00003F00u
#define DR_AGC_STEP_QUIET_SHIFT      16
#define DR_AGC_STEP_QUIET_MASK       0x00FF0000u

#define DR_RX_STATUS                 0x080u
#define DR_RX_STATUS_ATTEN_MASK      0x0000003Fu
#define DR_RX_STATUS_OVERLOAD        0x00000100u
#define DR_RX_STATUS_EPOCH           0x00000200u

#define DR_RX_IRQ_STATUS             0x084u
#define DR_RX_IRQ_ENABLE             0x088u
#define DR_RX_IRQ_VALID_DROP         0x00000001u
#define DR_RX_IRQ_OVERLOAD           0x00000002u
#define DR_RX_IRQ_OVERRANGE          0x00000004u
#define DR_RX_IRQ_ATTACK             0x00000008u
#define DR_RX_IRQ_RELEASE            0x00000010u
#define DR_RX_IRQ_FIFO_DROP(c)       (0x00000100u << (c))
#define DR_RX_IRQ_SATURATION(c)      (0x00001000u << (c))

#define DR_CNT_RX_OVERRANGE          0x0C0u
#define DR_CNT_RX_VALID_DROP         0x0C4u
#define DR_CNT_RX_ATTACK             0x0C8u
#define DR_CNT_RX_RELEASE            0x0CCu
#define DR_CNT_RX_OVERLOAD           0x0D0u
#define DR_CNT_RX_FIFO_DROP(c)       (0x0E0u + 4u * (c))
#define DR_CNT_RX_SAT(c)             (0x0F0u + 4u * (c))

/* Capture buffers, read only, sample n of 8,192. A read answers SLVERR
   while ADAPT_STATUS shows phase 2, 3 or 4. A pair capture holds band A
   in samples 0 to 4,095 and band B from sample 4,096 on. */
#define DR_CAP_REF_BASE              0x10000u
#define DR_CAP_OBS_BASE              0x18000u
#define DR_CAP_DEPTH                 8192u
#define DR_CAP_REF(n)                (DR_CAP_REF_BASE + 4u * (n))
#define DR_CAP_OBS(n)                (DR_CAP_OBS_BASE + 4u * (n))
#define DR_CAP_PAIR_DEPTH            4096u
#define DR_CAP_REF_A(n)              (DR_CAP_REF_BASE + 4u * (n))
#define DR_CAP_REF_B(n)              (DR_CAP_REF_BASE + 0x4000u + 4u * (n))
#define DR_CAP_OBS_A(n)              (DR_CAP_OBS_BASE + 4u * (n))
#define DR_CAP_OBS_B(n)              (DR_CAP_OBS_BASE + 0x4000u + 4u * (n))

#endif
