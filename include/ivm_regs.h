/* ============================================================================
 * ivm_regs.h
 * Ivinghoe-MIMO register map and descriptor layout
 * ============================================================================
 */

#ifndef IVM_REGS_H
#define IVM_REGS_H

/* ----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------
 */

#define IVM_REG_ID                  0x000u
#define IVM_REG_BUILD               0x004u
#define IVM_REG_CTRL                0x008u
#define IVM_REG_STATUS              0x00Cu
#define IVM_REG_GROUP_ACTIVE        0x010u
#define IVM_REG_RANK_THRESHOLD      0x014u
#define IVM_REG_COLLAPSE_RATIO      0x018u
#define IVM_REG_PIVOT_FLOOR         0x01Cu
#define IVM_REG_DL_POWER_LIMIT      0x020u
#define IVM_REG_WATCHDOG            0x024u
#define IVM_REG_SLOT_STATUS         0x028u
#define IVM_REG_SLOT_TIMEOUT        0x02Cu
#define IVM_REG_IRQ_ENABLE          0x030u
#define IVM_REG_IRQ_STATUS          0x034u
#define IVM_REG_ERR_STATUS          0x040u
#define IVM_REG_ERR_FIRST           0x044u
#define IVM_REG_ERR_COUNT           0x048u
#define IVM_REG_CNT_BASIS_SAT       0x04Cu
#define IVM_REG_CNT_LATE_JOB        0x050u
#define IVM_REG_CNT_DESC_REJECT     0x054u
#define IVM_REG_CNT_GROUP_MALFORMED 0x058u
#define IVM_REG_CNT_RANK_DROP       0x05Cu
#define IVM_REG_CNT_LAYER_COLLAPSE  0x060u
#define IVM_REG_CNT_PIVOT_FLOOR     0x064u
#define IVM_REG_CNT_SATURATION      0x068u
#define IVM_REG_CNT_SOLVE_SAT       0x06Cu
#define IVM_REG_PM_CTRL             0x070u
#define IVM_REG_PM_WINDOW           0x074u
#define IVM_REG_PM_CLEAR            0x078u
#define IVM_REG_PM_STATUS           0x07Cu
#define IVM_REG_PM_COLUMN(c)        (0x0C0u + 4u * (unsigned)(c))
#define IVM_REG_PM_UNIT(u)          (0x0E0u + 4u * (unsigned)(u))
#define IVM_REG_SAT_ANT(p)          (0x100u + 4u * (unsigned)(p))
#define IVM_REG_SAT_LANE(i)         (0x140u + 4u * (unsigned)(i))
#define IVM_REG_SINR(i)             (0x180u + 4u * (unsigned)(i))
#define IVM_REG_DESC_DATA(w)        (0x200u + 4u * (unsigned)(w))
#define IVM_REG_DESC_PUSH           0x240u
#define IVM_REG_DESC_LEVEL          0x244u
#define IVM_REG_CAL_CTRL            0x260u
#define IVM_REG_CAL_STATUS          0x264u
#define IVM_REG_CAL_COEF(a)         (0x300u + 4u * (unsigned)(a))

/* Weights-only build */
#define IVM_REG_RING_BASE_LO        0x080u
#define IVM_REG_RING_BASE_HI        0x084u
#define IVM_REG_RING_SIZE           0x088u
#define IVM_REG_RING_PROD           0x08Cu
#define IVM_REG_RING_CONS           0x090u
#define IVM_REG_STATUS_BASE_LO      0x094u
#define IVM_REG_STATUS_BASE_HI      0x098u
#define IVM_REG_STATUS_SIZE         0x09Cu
#define IVM_REG_STATUS_COUNT        0x0A0u
#define IVM_REG_AXI_STATUS          0x0A4u
#define IVM_REG_AXI_CTRL            0x0A8u

#define IVM_NUM_SAT_ANT             8u
#define IVM_NUM_SAT_LANE            16u
#define IVM_NUM_SINR                16u
#define IVM_DESC_WORDS              16u
#define IVM_DESC_QUEUE_DEPTH        16u
#define IVM_NUM_PM_COLUMN           8u
#define IVM_NUM_PM_UNIT             7u
#define IVM_CAL_COEF_WORDS          64u

/* ----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------
 */

#define IVM_ID_VALUE                0x49560100u
#define IVM_GROUP_ACTIVE_RESET      68u
#define IVM_RANK_THRESHOLD_RESET    0x0100u
#define IVM_COLLAPSE_RATIO_RESET    0x0100u
#define IVM_PIVOT_FLOOR_RESET       0x00000100u
#define IVM_DL_POWER_LIMIT_RESET    0x4000u
#define IVM_WATCHDOG_RESET          0x004000u
#define IVM_SLOT_TIMEOUT_RESET      0x005A0000u
#define IVM_COUNTER_MAX             0xFFFFFFFFu
#define IVM_PM_CTRL_RESET           0x00000002u
#define IVM_CAL_COEF_RESET          0x00004000u

/* ----------------------------------------------------------------------------
 * Register fields, masks in place
 * ----------------------------------------------------------------------------
 */

#define IVM_ID_BLOCK_SHIFT                  16u
#define IVM_ID_BLOCK_MASK                   0xFFFF0000u
#define IVM_ID_MAJOR_SHIFT                  8u
#define IVM_ID_MAJOR_MASK                   0x0000FF00u
#define IVM_ID_MINOR_SHIFT                  0u
#define IVM_ID_MINOR_MASK                   0x000000FFu

#define IVM_BUILD_NUM_ANT_SHIFT             0u
#define IVM_BUILD_NUM_ANT_MASK              0x000000FFu
#define IVM_BUILD_NUM_LAYER_SHIFT           8u
#define IVM_BUILD_NUM_LAYER_MASK            0x0000FF00u
#define IVM_BUILD_NUM_NULL_SHIFT            16u
#define IVM_BUILD_NUM_NULL_MASK             0x000F0000u
#define IVM_BUILD_NUM_GROUP_SHIFT           20u
#define IVM_BUILD_NUM_GROUP_MASK            0x07F00000u
#define IVM_BUILD_NUM_COLUMN_SHIFT          28u
#define IVM_BUILD_NUM_COLUMN_MASK           0x70000000u
#define IVM_BUILD_WEIGHTS_ONLY_SHIFT        31u
#define IVM_BUILD_WEIGHTS_ONLY_MASK         0x80000000u

#define IVM_CTRL_ENABLE_SHIFT               0u
#define IVM_CTRL_ENABLE_MASK                0x00000001u

#define IVM_STATUS_QUEUE_LEVEL_SHIFT        0u
#define IVM_STATUS_QUEUE_LEVEL_MASK         0x0000001Fu
#define IVM_STATUS_QUEUE_FULL_SHIFT         5u
#define IVM_STATUS_QUEUE_FULL_MASK          0x00000020u
#define IVM_STATUS_BANK0_STATE_SHIFT        6u
#define IVM_STATUS_BANK0_STATE_MASK         0x000000C0u
#define IVM_STATUS_BANK1_STATE_SHIFT        8u
#define IVM_STATUS_BANK1_STATE_MASK         0x00000300u
#define IVM_STATUS_DL_BANK_VALID_SHIFT      10u
#define IVM_STATUS_DL_BANK_VALID_MASK       0x00000400u
#define IVM_STATUS_DL_BANK_SHIFT            11u
#define IVM_STATUS_DL_BANK_MASK             0x00000800u
#define IVM_STATUS_UL_BANK_VALID_SHIFT      12u
#define IVM_STATUS_UL_BANK_VALID_MASK       0x00001000u
#define IVM_STATUS_UL_BANK_SHIFT            13u
#define IVM_STATUS_UL_BANK_MASK             0x00002000u
#define IVM_STATUS_ENGINE_BUSY_SHIFT        14u
#define IVM_STATUS_ENGINE_BUSY_MASK         0x00004000u

#define IVM_BANK_FREE                       0u
#define IVM_BANK_WRITING                    1u
#define IVM_BANK_COMPLETE                   2u

#define IVM_GROUP_ACTIVE_SHIFT              0u
#define IVM_GROUP_ACTIVE_MASK               0x0000007Fu
#define IVM_RANK_THRESHOLD_MASK             0x0000FFFFu
#define IVM_COLLAPSE_RATIO_MASK             0x0000FFFFu
#define IVM_PIVOT_FLOOR_MASK                0xFFFFFFFFu
#define IVM_DL_POWER_LIMIT_MASK             0x0000FFFFu
#define IVM_WATCHDOG_MASK                   0x00FFFFFFu
#define IVM_SLOT_TIMEOUT_MASK               0x0FFFFFFFu

#define IVM_SLOT_STATUS_BANK0_SLOT_SHIFT    0u
#define IVM_SLOT_STATUS_BANK0_SLOT_MASK     0x000000FFu
#define IVM_SLOT_STATUS_BANK1_SLOT_SHIFT    8u
#define IVM_SLOT_STATUS_BANK1_SLOT_MASK     0x0000FF00u
#define IVM_SLOT_STATUS_DL_SLOT_SHIFT       16u
#define IVM_SLOT_STATUS_DL_SLOT_MASK        0x00FF0000u
#define IVM_SLOT_STATUS_UL_SLOT_SHIFT       24u
#define IVM_SLOT_STATUS_UL_SLOT_MASK        0xFF000000u

/* IRQ_ENABLE and IRQ_STATUS */
#define IVM_IRQ_ERROR_MASK                  0x00000001u
#define IVM_IRQ_SLOT_READY_MASK             0x00000002u
#define IVM_IRQ_DL_SWAP_MASK                0x00000004u
#define IVM_IRQ_UL_SWAP_MASK                0x00000008u
#define IVM_IRQ_ALL_MASK                    0x0000000Fu

/* ERR_STATUS holds bit c for error code c */
#define IVM_ERR_STATUS_BIT(c)               (1u << (unsigned)(c))
#define IVM_ERR_STATUS_MASK                 0x00003FFEu

#define IVM_ERR_FIRST_CODE_SHIFT            0u
#define IVM_ERR_FIRST_CODE_MASK             0x0000000Fu
#define IVM_ERR_FIRST_SLOT_SHIFT            8u
#define IVM_ERR_FIRST_SLOT_MASK             0x0000FF00u
#define IVM_ERR_FIRST_GROUP_SHIFT           16u
#define IVM_ERR_FIRST_GROUP_MASK            0x007F0000u
#define IVM_ERR_FIRST_VALID_SHIFT           31u
#define IVM_ERR_FIRST_VALID_MASK            0x80000000u

#define IVM_SINR_VALUE_SHIFT                0u
#define IVM_SINR_VALUE_MASK                 0x000000FFu
#define IVM_SINR_VALID_SHIFT                8u
#define IVM_SINR_VALID_MASK                 0x00000100u
#define IVM_SINR_NONE                       0x80u

#define IVM_DESC_LEVEL_SHIFT                0u
#define IVM_DESC_LEVEL_MASK                 0x0000001Fu

#define IVM_RING_BASE_LO_MASK               0xFFFFFFC0u
#define IVM_RING_INDEX_MASK                 0x0000FFFFu
#define IVM_STATUS_BASE_LO_MASK             0xFFFFFFC0u

#define IVM_AXI_STATUS_WRITES_SHIFT         0u
#define IVM_AXI_STATUS_WRITES_MASK          0x0000000Fu
#define IVM_AXI_STATUS_READ_BUSY_MASK       0x00000010u
#define IVM_AXI_STATUS_SLOT_BUSY_MASK       0x00000020u
#define IVM_AXI_STATUS_STATUS_PENDING_MASK  0x00000040u
#define IVM_AXI_STATUS_QUIET_MASK           0x00000080u

#define IVM_AXI_CTRL_STOP_MASK              0x00000001u

#define IVM_PM_CTRL_FORCE_ON_SHIFT          0u
#define IVM_PM_CTRL_FORCE_ON_MASK           0x00000001u
#define IVM_PM_CTRL_FREEZE_SHIFT            1u
#define IVM_PM_CTRL_FREEZE_MASK             0x00000002u

#define IVM_PM_STATUS_COLUMN_SHIFT          0u
#define IVM_PM_STATUS_COLUMN_MASK           0x000000FFu
#define IVM_PM_STATUS_UNIT_SHIFT            8u
#define IVM_PM_STATUS_UNIT_MASK             0x00007F00u

#define IVM_CAL_CTRL_ENABLE_SHIFT           0u
#define IVM_CAL_CTRL_ENABLE_MASK            0x00000001u
#define IVM_CAL_CTRL_COMMIT_SHIFT           1u
#define IVM_CAL_CTRL_COMMIT_MASK            0x00000002u

#define IVM_CAL_STATUS_PENDING_SHIFT        0u
#define IVM_CAL_STATUS_PENDING_MASK         0x00000001u
#define IVM_CAL_STATUS_COUNT_SHIFT          8u
#define IVM_CAL_STATUS_COUNT_MASK           0x0000FF00u
#define IVM_CAL_STATUS_DL_COUNT_SHIFT       16u
#define IVM_CAL_STATUS_DL_COUNT_MASK        0x00FF0000u
#define IVM_CAL_STATUS_UL_COUNT_SHIFT       24u
#define IVM_CAL_STATUS_UL_COUNT_MASK        0xFF000000u

/* CAL_COEF(a), signed Q2.14 parts, accepted while I*I + Q*Q <= limit */
#define IVM_CAL_COEF_I_SHIFT                0u
#define IVM_CAL_COEF_I_MASK                 0x0000FFFFu
#define IVM_CAL_COEF_Q_SHIFT                16u
#define IVM_CAL_COEF_Q_MASK                 0xFFFF0000u
#define IVM_CAL_FRAC                        14u
#define IVM_CAL_MAG_LIMIT                   0x10000000u

/* Engine units of PM_UNIT and PM_STATUS */
#define IVM_PM_UNIT_VEC                     0u
#define IVM_PM_UNIT_LOAD                    1u
#define IVM_PM_UNIT_ORTH                    2u
#define IVM_PM_UNIT_PROJ                    3u
#define IVM_PM_UNIT_GRAM                    4u
#define IVM_PM_UNIT_CHOL                    5u
#define IVM_PM_UNIT_SOLVE                   6u

/* ----------------------------------------------------------------------------
 * Error codes
 * ----------------------------------------------------------------------------
 */

#define IVM_ERR_NONE                        0u
#define IVM_ERR_LATE_JOB                    1u
#define IVM_ERR_DESC_REJECT                 2u
#define IVM_ERR_QUEUE_FULL                  3u
#define IVM_ERR_GROUP_MALFORMED             4u
#define IVM_ERR_GROUP_ORDER                 5u
#define IVM_ERR_SYMBOL_LENGTH               6u
#define IVM_ERR_PORT_MISMATCH               7u
#define IVM_ERR_STALE_SLOT                  8u
#define IVM_ERR_SYMBOL_COUNT                9u
#define IVM_ERR_WATCHDOG                    10u
#define IVM_ERR_AXI                         11u
#define IVM_ERR_CAL_RANGE                   12u
#define IVM_ERR_CAL_PENDING                 13u

/* ----------------------------------------------------------------------------
 * Descriptor words, staged in DESC_DATA
 * ----------------------------------------------------------------------------
 */

#define IVM_DESC_W0_SLOT_SHIFT              0u
#define IVM_DESC_W0_SLOT_MASK               0x000000FFu
#define IVM_DESC_W0_END_OF_SLOT_SHIFT       8u
#define IVM_DESC_W0_END_OF_SLOT_MASK        0x00000100u
#define IVM_DESC_W0_FIRST_GROUP_SHIFT       16u
#define IVM_DESC_W0_FIRST_GROUP_MASK        0x007F0000u
#define IVM_DESC_W0_LAST_GROUP_SHIFT        24u
#define IVM_DESC_W0_LAST_GROUP_MASK         0x7F000000u

#define IVM_DESC_W1_OWN_MASK_SHIFT          0u
#define IVM_DESC_W1_OWN_MASK_MASK           0x0000FFFFu
#define IVM_DESC_W1_NULL_MASK_SHIFT         16u
#define IVM_DESC_W1_NULL_MASK_MASK          0x00FF0000u

#define IVM_DESC_W2_DL_REG                  2u
#define IVM_DESC_W3_UL_NOISE                3u

/* Stream lane of own user u */
#define IVM_DESC_LAYER_MAP_WORD(u)          (4u + (unsigned)(u) / 8u)
#define IVM_DESC_LAYER_MAP_SHIFT(u)         (4u * ((unsigned)(u) % 8u))
#define IVM_DESC_LAYER_MAP_MASK(u)          (0xFu << IVM_DESC_LAYER_MAP_SHIFT(u))

#define IVM_DESC_W6_NUM_DL_SYMBOLS_SHIFT    0u
#define IVM_DESC_W6_NUM_DL_SYMBOLS_MASK     0x000000FFu
#define IVM_DESC_W6_NUM_UL_SYMBOLS_SHIFT    8u
#define IVM_DESC_W6_NUM_UL_SYMBOLS_MASK     0x0000FF00u

/* Weights-only build */
#define IVM_DESC_W8_DEST_ADDR_LO            8u
#define IVM_DESC_W9_DEST_ADDR_HI            9u

/* ----------------------------------------------------------------------------
 * Weights-only memory layout
 * ----------------------------------------------------------------------------
 */

#define IVM_RING_ENTRY_BYTES                64u
#define IVM_STATUS_RECORD_BYTES             64u

/* Group record of n antennas and l layers, byte offsets */
#define IVM_RECORD_BYTES(n, l)              (256u + 8u * (unsigned)(n) * (unsigned)(l))
#define IVM_RECORD_SIDE                     0u
#define IVM_RECORD_GAIN(k)                  (64u + 4u * (unsigned)(k))
#define IVM_RECORD_ERROR(k)                 (128u + 4u * (unsigned)(k))
#define IVM_RECORD_DL(n, k, a)              (256u + 4u * ((unsigned)(k) * (n) + (unsigned)(a)))
#define IVM_RECORD_UL(n, l, k, a)           (256u + 4u * (((unsigned)(l) + (unsigned)(k)) * (n) \
                                                          + (unsigned)(a)))

/* Side beat words */
#define IVM_SIDE_W0_SLOT_MASK               0x000000FFu
#define IVM_SIDE_W0_GROUP_SHIFT             8u
#define IVM_SIDE_W0_GROUP_MASK              0x00007F00u
#define IVM_SIDE_W0_MUTED_MASK              0x00010000u
#define IVM_SIDE_W0_LAYERS_SHIFT            24u
#define IVM_SIDE_W0_LAYERS_MASK             0x1F000000u
#define IVM_SIDE_W1_OWN_MASK_MASK           0x0000FFFFu
#define IVM_SIDE_W1_COLLAPSED_SHIFT         16u
#define IVM_SIDE_W1_COLLAPSED_MASK          0xFFFF0000u
#define IVM_SIDE_W4_DL_EXP_MASK             0x000000FFu
#define IVM_SIDE_W4_RANK_SHIFT              16u
#define IVM_SIDE_W4_RANK_MASK               0x000F0000u
#define IVM_SIDE_W9_CAL_COUNT_MASK          0x000000FFu
#define IVM_SIDE_W9_CAL_ENABLE_MASK         0x00000100u

/* Stream lane of own user u, as in the descriptor */
#define IVM_SIDE_LAYER_MAP_WORD(u)          (2u + (unsigned)(u) / 8u)
#define IVM_SIDE_LAYER_MAP_SHIFT(u)         (4u * ((unsigned)(u) % 8u))
#define IVM_SIDE_LAYER_MAP_MASK(u)          (0xFu << IVM_SIDE_LAYER_MAP_SHIFT(u))

/* Signed uplink exponent of layer k */
#define IVM_SIDE_UL_EXP_WORD(k)             (5u + (unsigned)(k) / 4u)
#define IVM_SIDE_UL_EXP_SHIFT(k)            (8u * ((unsigned)(k) % 4u))
#define IVM_SIDE_UL_EXP_MASK(k)             (0xFFu << IVM_SIDE_UL_EXP_SHIFT(k))

/* Status record words */
#define IVM_STATUS_W0_SLOT_MASK             0x000000FFu
#define IVM_STATUS_W0_STATUS_SHIFT          8u
#define IVM_STATUS_W0_STATUS_MASK           0x00000300u
#define IVM_STATUS_W0_CODE_SHIFT            16u
#define IVM_STATUS_W0_CODE_MASK             0x000F0000u
#define IVM_STATUS_W0_PHASE_MASK            0x80000000u
#define IVM_STATUS_W1_GROUPS_MASK           0x000000FFu
#define IVM_STATUS_W3_RING_INDEX_MASK       0x0000FFFFu
#define IVM_STATUS_W3_RESP_SHIFT            16u
#define IVM_STATUS_W3_RESP_MASK             0x00030000u
#define IVM_STATUS_W4_FIRST_MASK            0x0000FFFFu
#define IVM_STATUS_W4_LAST_SHIFT            16u
#define IVM_STATUS_W4_LAST_MASK             0xFFFF0000u
#define IVM_STATUS_W5_REJECTED_MASK         0x0000FFFFu
#define IVM_STATUS_W5_LOST_SHIFT            16u
#define IVM_STATUS_W5_LOST_MASK             0xFFFF0000u

#define IVM_STATUS_OK                       0u
#define IVM_STATUS_WRITE_FAILED             1u
#define IVM_STATUS_FETCH_FAILED             2u
#define IVM_STATUS_INCOMPLETE               3u

/* Group numbers logged with AXI errors outside group records */
#define IVM_AXI_GROUP_FETCH                 126u
#define IVM_AXI_GROUP_STATUS                127u

#endif /* IVM_REGS_H */
