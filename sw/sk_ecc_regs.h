#ifndef SK_ECC_REGS_H
#define SK_ECC_REGS_H

/* register offsets */
#define SK_ECC_ID                   0x000u
#define SK_ECC_GEOMETRY             0x004u
#define SK_ECC_CTRL                 0x008u
#define SK_ECC_WRR_WEIGHT0          0x010u
#define SK_ECC_WRR_WEIGHT1          0x014u
#define SK_ECC_CE_THRESH            0x018u
#define SK_ECC_SCRUB_PERIOD         0x01Cu
#define SK_ECC_SCRUB_BACKLOG        0x020u
#define SK_ECC_EXIT_MODE            0x024u
#define SK_ECC_IRQ_SPACING          0x028u
#define SK_ECC_IRQ_ENABLE           0x02Cu
#define SK_ECC_SCRUB_CTRL           0x030u
#define SK_ECC_SCRUB_PASSES         0x034u
#define SK_ECC_SCRUB_LAST           0x038u
#define SK_ECC_SCRUB_POS            0x03Cu
#define SK_ECC_STATUS               0x040u
#define SK_ECC_ALARM                0x044u
#define SK_ECC_UE_COUNT             0x048u
#define SK_ECC_ADDR_COUNT           0x04Cu
#define SK_ECC_POISON_COUNT         0x050u
#define SK_ECC_HARD_COUNT           0x054u
#define SK_ECC_HARD_INFO            0x058u
#define SK_ECC_HARD_CLEAR           0x05Cu
#define SK_ECC_FIRST_ADDR           0x060u
#define SK_ECC_FIRST_SYN            0x064u
#define SK_ECC_FIRST_INFO           0x068u
#define SK_ECC_CAPTURE_CLEAR        0x06Cu
#define SK_ECC_LAST_ADDR            0x070u
#define SK_ECC_LAST_SYN             0x074u
#define SK_ECC_LAST_INFO            0x078u
#define SK_ECC_INJ_KEY              0x080u
#define SK_ECC_INJ_CTRL             0x084u
#define SK_ECC_INJ_MATCH            0x088u
#define SK_ECC_INJ_MATCH_MASK       0x08Cu
#define SK_ECC_INJ_NTH              0x090u
#define SK_ECC_INJ_SEED             0x094u
#define SK_ECC_INJ_ROW_FLIP         0x098u
#define SK_ECC_INJ_FOLD_FLIP        0x09Cu
#define SK_ECC_INJ_MASK(k)          (0x0A0u + 4u * (unsigned)(k))
#define SK_ECC_INJ_STATUS           0x0C4u
#define SK_ECC_INJ_FIRED            0x0C8u
#define SK_ECC_INJ_LAST             0x0CCu
#define SK_ECC_CE_COUNT(b)          (0x100u + 4u * (unsigned)(b))
#define SK_ECC_HARD_ADDR(k)         (0x180u + 4u * (unsigned)(k))
#define SK_ECC_REPAIR_CTRL          0x200u
#define SK_ECC_REPAIR_CMD           0x204u
#define SK_ECC_REPAIR_STATUS        0x208u
#define SK_ECC_REPAIR_RESULT        0x20Cu
#define SK_ECC_REPAIR_ADDR          0x210u
#define SK_ECC_REPAIR_DROPPED       0x214u
#define SK_ECC_SPARES_USED(k)       (0x220u + 4u * (unsigned)(k))
#define SK_ECC_DEC_COUNT            0x240u
#define SK_ECC_DEC_FIRST_ADDR       0x244u
#define SK_ECC_DEC_FIRST_INFO       0x248u
#define SK_ECC_DEC_LAST_ADDR        0x24Cu
#define SK_ECC_DEC_LAST_INFO        0x250u
#define SK_ECC_SCRUB_ALIGN          0x260u
#define SK_ECC_SCRUB_FORCED         0x264u
#define SK_ECC_CHIRP_COUNT          0x268u
#define SK_ECC_BANK_RUN             0x300u
#define SK_ECC_BANK_RETAINED        0x304u
#define SK_ECC_BANK_PASS            0x308u

/* spare rows per bank, the build parameter SPARE_ROWS (4 in every shipped build) */
#ifndef SK_ECC_SPARE_ROWS
#define SK_ECC_SPARE_ROWS           4u
#endif
#define SK_ECC_REMAP(b, s)          (0x400u + 4u * ((unsigned)(b) * SK_ECC_SPARE_ROWS + (unsigned)(s)))

/* reset values */
#define SK_ECC_ID_RESET             0x534B4543u
#define SK_ECC_CTRL_RESET           0x00000000u
#define SK_ECC_WRR_WEIGHT0_RESET    0x11111111u
#define SK_ECC_WRR_WEIGHT1_RESET    0x00000011u
#define SK_ECC_CE_THRESH_RESET      0x00000010u
#define SK_ECC_SCRUB_PERIOD_RESET   0x00000000u
#define SK_ECC_SCRUB_BACKLOG_RESET  0x00000004u
#define SK_ECC_EXIT_MODE_RESET      0x00000000u
#define SK_ECC_IRQ_SPACING_RESET    0x00000000u
#define SK_ECC_IRQ_ENABLE_RESET     0x00000000u
#define SK_ECC_SCRUB_CTRL_RESET     0x00000000u
#define SK_ECC_INJ_SEED_RESET       0x00000001u
#define SK_ECC_STATUS_RESET         0x00000000u
#define SK_ECC_ALARM_RESET          0x00000000u
#define SK_ECC_UE_COUNT_RESET       0x00000000u
#define SK_ECC_ADDR_COUNT_RESET     0x00000000u
#define SK_ECC_POISON_COUNT_RESET   0x00000000u
#define SK_ECC_FIRST_ADDR_RESET     0x00000000u
#define SK_ECC_FIRST_SYN_RESET      0x00000000u
#define SK_ECC_FIRST_INFO_RESET     0x00000000u
#define SK_ECC_LAST_ADDR_RESET      0x00000000u
#define SK_ECC_LAST_SYN_RESET       0x00000000u
#define SK_ECC_LAST_INFO_RESET      0x00000000u
#define SK_ECC_CE_COUNT_RESET       0x00000000u
#define SK_ECC_BANK_RUN_RESET       0x00000000u
#define SK_ECC_REPAIR_CTRL_RESET    0x00000000u
#define SK_ECC_REPAIR_STATUS_RESET  0x00000000u
#define SK_ECC_REPAIR_RESULT_RESET  0x00000000u
#define SK_ECC_REPAIR_ADDR_RESET    0x00000000u
#define SK_ECC_REPAIR_DROPPED_RESET 0x00000000u
#define SK_ECC_SPARES_USED_RESET    0x00000000u
#define SK_ECC_REMAP_RESET          0x00000000u
#define SK_ECC_DEC_COUNT_RESET      0x00000000u
#define SK_ECC_DEC_FIRST_ADDR_RESET 0x00000000u
#define SK_ECC_DEC_FIRST_INFO_RESET 0x00000000u
#define SK_ECC_DEC_LAST_ADDR_RESET  0x00000000u
#define SK_ECC_DEC_LAST_INFO_RESET  0x00000000u
#define SK_ECC_SCRUB_ALIGN_RESET    0x00000000u
#define SK_ECC_SCRUB_FORCED_RESET   0x00000000u
#define SK_ECC_CHIRP_COUNT_RESET    0x00000000u

/* ID */
#define SK_ECC_ID_VALUE             0x534B4543u

/* GEOMETRY */
#define SK_ECC_GEOMETRY_BANKS_SHIFT   0
#define SK_ECC_GEOMETRY_BANKS_MASK    0x000000FFu
#define SK_ECC_GEOMETRY_PORTS_SHIFT   8
#define SK_ECC_GEOMETRY_PORTS_MASK    0x00000F00u
#define SK_ECC_GEOMETRY_ECC_T_SHIFT   12
#define SK_ECC_GEOMETRY_ECC_T_MASK    0x0000F000u
#define SK_ECC_GEOMETRY_DATA_W_SHIFT  16
#define SK_ECC_GEOMETRY_DATA_W_MASK   0xFFFF0000u

/* CTRL */
#define SK_ECC_CTRL_CFG_LOCK        0x00000001u

/* WRR_WEIGHT0 holds requesters 0 to 7, WRR_WEIGHT1 requesters 8 to 15 */
#define SK_ECC_WRR_WEIGHT_REG(r)    (((unsigned)(r) < 8u) ? SK_ECC_WRR_WEIGHT0 : SK_ECC_WRR_WEIGHT1)
#define SK_ECC_WRR_WEIGHT_SHIFT(r)  (4u * ((unsigned)(r) & 7u))
#define SK_ECC_WRR_WEIGHT_MASK(r)   (0xFu << SK_ECC_WRR_WEIGHT_SHIFT(r))

/* CE_THRESH, SCRUB_PERIOD, SCRUB_BACKLOG, IRQ_SPACING */
#define SK_ECC_CE_THRESH_MASK       0x0000FFFFu
#define SK_ECC_SCRUB_PERIOD_MASK    0x00FFFFFFu
#define SK_ECC_SCRUB_BACKLOG_MASK   0x0000FFFFu
#define SK_ECC_IRQ_SPACING_MASK     0x0000FFFFu

/* EXIT_MODE: bit b selects the exit pass of bank b */
#define SK_ECC_EXIT_MODE_BANK(b)    (1u << (unsigned)(b))
#define SK_ECC_EXIT_MODE_SCRUB      0u
#define SK_ECC_EXIT_MODE_ZERO_FILL  1u

/* STATUS and IRQ_ENABLE bits */
#define SK_ECC_STATUS_CE_THRESH     0x00000001u
#define SK_ECC_STATUS_UE            0x00000002u
#define SK_ECC_STATUS_HARD_FAULT    0x00000004u
#define SK_ECC_STATUS_CFG_MISMATCH  0x00000008u
#define SK_ECC_STATUS_OVERFLOW      0x00000010u
#define SK_ECC_STATUS_SCRUB_LATE    0x00000020u
#define SK_ECC_STATUS_REPAIR_REFUSED 0x00000040u
#define SK_ECC_STATUS_REMAP_PARITY  0x00000080u
#define SK_ECC_STATUS_DEC_FAULT     0x00000100u
#define SK_ECC_IRQ_ENABLE_MASK      0x000001FFu

/* SCRUB_CTRL and SCRUB_POS */
#define SK_ECC_SCRUB_CTRL_ENABLE    0x00000001u
#define SK_ECC_SCRUB_CTRL_ALIGN     0x00000002u
#define SK_ECC_SCRUB_POS_WINDOW     0x40000000u
#define SK_ECC_SCRUB_POS_ON         0x80000000u

/* SCRUB_ALIGN: chirp guard and window lengths in cycles, a WINDOW of 0 lasts until the next ramp */
#define SK_ECC_SCRUB_ALIGN_GUARD_SHIFT  0
#define SK_ECC_SCRUB_ALIGN_GUARD_MASK   0x0000FFFFu
#define SK_ECC_SCRUB_ALIGN_WINDOW_SHIFT 16
#define SK_ECC_SCRUB_ALIGN_WINDOW_MASK  0xFFFF0000u

/* HARD_INFO, HARD_CLEAR and HARD_ADDR */
#define SK_ECC_HARD_INFO_COUNT_MASK 0x0000000Fu
#define SK_ECC_HARD_INFO_OVERFLOW   0x00000100u
#define SK_ECC_HARD_CLEAR_LIST      0x00000001u
#define SK_ECC_HARD_ADDR_REFUSED    0x20000000u
#define SK_ECC_HARD_ADDR_REPAIRED   0x40000000u
#define SK_ECC_HARD_ADDR_VALID      0x80000000u
#define SK_ECC_HARD_LIST_LEN        8u

/* REPAIR_CTRL, REPAIR_CMD and REPAIR_ADDR */
#define SK_ECC_REPAIR_CTRL_AUTO     0x00000001u
#define SK_ECC_REPAIR_FOLD_MASK     0x00FFFFFFu

/* REPAIR_STATUS */
#define SK_ECC_REPAIR_STATUS_BUSY          0x00000001u
#define SK_ECC_REPAIR_STATUS_PENDING_SHIFT 4
#define SK_ECC_REPAIR_STATUS_PENDING_MASK  0x000000F0u
#define SK_ECC_REPAIR_STATUS_IN_FLIGHT     0x00000100u

/* REPAIR_RESULT */
#define SK_ECC_REPAIR_RESULT_CODE_SHIFT  0
#define SK_ECC_REPAIR_RESULT_CODE_MASK   0x0000000Fu
#define SK_ECC_REPAIR_RESULT_COMMAND     0x00000010u
#define SK_ECC_REPAIR_RESULT_VALID       0x80000000u

/* repair result codes */
#define SK_ECC_REPAIR_NONE          0u
#define SK_ECC_REPAIR_COPIED        1u
#define SK_ECC_REPAIR_CORRECTED     2u
#define SK_ECC_REPAIR_POISONED      3u
#define SK_ECC_REPAIR_OUTSIDE       4u
#define SK_ECC_REPAIR_INSTALLED     5u
#define SK_ECC_REPAIR_QUEUED        6u
#define SK_ECC_REPAIR_NO_SPARE      7u
#define SK_ECC_REPAIR_FULL          8u
#define SK_ECC_REPAIR_DEC_FAULT     9u

/* SPARES_USED: 4 bits per bank, banks 8k to 8k + 7 in SPARES_USED[k] */
#define SK_ECC_SPARES_USED_REG(b)   SK_ECC_SPARES_USED((unsigned)(b) >> 3)
#define SK_ECC_SPARES_USED_SHIFT(b) (4u * ((unsigned)(b) & 7u))
#define SK_ECC_SPARES_USED_MASK(b)  (0xFu << SK_ECC_SPARES_USED_SHIFT(b))

/* REMAP: the row in the low bits, [ROW_W-1:0] of the build */
#define SK_ECC_REMAP_ROW_MASK       0x00FFFFFFu
#define SK_ECC_REMAP_PARITY         0x40000000u
#define SK_ECC_REMAP_VALID          0x80000000u

/* injection unlock keys */
#define SK_ECC_INJ_KEY1             0x494E4A31u
#define SK_ECC_INJ_KEY2             0x494E4A32u
#define SK_ECC_INJ_KEY_UNLOCKED     0x00000001u
#define SK_ECC_INJ_KEY_STRAP        0x00000002u

/* INJ_CTRL */
#define SK_ECC_INJ_CTRL_KIND_SHIFT    0
#define SK_ECC_INJ_CTRL_KIND_MASK     0x00000003u
#define SK_ECC_INJ_KIND_STORED        0u
#define SK_ECC_INJ_KIND_READ_RETURN   1u
#define SK_ECC_INJ_KIND_ADDRESS       2u
#define SK_ECC_INJ_KIND_SELF_TEST     3u
#define SK_ECC_INJ_CTRL_EVERY         0x00000004u
#define SK_ECC_INJ_CTRL_LFSR          0x00000008u
#define SK_ECC_INJ_CTRL_BITS_SHIFT    4
#define SK_ECC_INJ_CTRL_BITS_MASK     0x00000070u
#define SK_ECC_INJ_CTRL_REGION_SHIFT  8
#define SK_ECC_INJ_CTRL_REGION_MASK   0x00000700u
#define SK_ECC_INJ_REGION_ANY         0u
#define SK_ECC_INJ_REGION_DATA        1u
#define SK_ECC_INJ_REGION_CHECK       2u
#define SK_ECC_INJ_REGION_PARITY      3u
#define SK_ECC_INJ_REGION_FOLD        4u
#define SK_ECC_INJ_CTRL_PORTS_SHIFT   16
#define SK_ECC_INJ_CTRL_PORTS_MASK    0x000F0000u
#define SK_ECC_INJ_CTRL_ENGINE        0x00100000u
#define SK_ECC_INJ_CTRL_SCRUB         0x00200000u
#define SK_ECC_INJ_CTRL_ARM           0x80000000u

/* INJ_STATUS and INJ_LAST */
#define SK_ECC_INJ_STATUS_ARMED     0x00000001u
#define SK_ECC_INJ_STATUS_UNLOCKED  0x00000002u
#define SK_ECC_INJ_STATUS_STRAP     0x00000004u
#define SK_ECC_INJ_STATUS_DRAWING   0x00000008u
#define SK_ECC_INJ_STATUS_WAITING   0x00000010u
#define SK_ECC_INJ_LAST_KIND_SHIFT  24
#define SK_ECC_INJ_LAST_KIND_MASK   0x03000000u
#define SK_ECC_INJ_LAST_VALID       0x80000000u

/* ALARM */
#define SK_ECC_ALARM_CE             0x00000001u
#define SK_ECC_ALARM_UE             0x00000002u
#define SK_ECC_ALARM_HARD           0x00000004u
#define SK_ECC_ALARM_CFG            0x00000008u
#define SK_ECC_ALARM_IRQ            0x00000010u
#define SK_ECC_ALARM_DEC            0x00000020u

/* event counters */
#define SK_ECC_COUNT_MASK           0x0000FFFFu

/* FIRST_INFO and LAST_INFO */
#define SK_ECC_INFO_OUTCOME_SHIFT   0
#define SK_ECC_INFO_OUTCOME_MASK    0x00000007u
#define SK_ECC_INFO_SOURCE_SHIFT    4
#define SK_ECC_INFO_SOURCE_MASK     0x000000F0u
#define SK_ECC_INFO_VALID           0x80000000u

/* outcome codes */
#define SK_ECC_OUTCOME_CLEAN        0u
#define SK_ECC_OUTCOME_CORRECTED    1u
#define SK_ECC_OUTCOME_UNCORR       2u
#define SK_ECC_OUTCOME_ADDR_ERROR   3u
#define SK_ECC_OUTCOME_POISON       4u

/* DEC_FIRST_INFO and DEC_LAST_INFO; DEC_FIRST_ADDR and DEC_LAST_ADDR hold the fold address */
#define SK_ECC_DEC_INFO_SOURCE_SHIFT  4
#define SK_ECC_DEC_INFO_SOURCE_MASK   0x000000F0u
#define SK_ECC_DEC_INFO_READING_SHIFT 8
#define SK_ECC_DEC_INFO_READING_MASK  0x00000700u
#define SK_ECC_DEC_INFO_SLOW_EXIT     0x00001000u
#define SK_ECC_DEC_INFO_VALID         0x80000000u

/* decoder-fault readings */
#define SK_ECC_DEC_READ_PORT        0u
#define SK_ECC_DEC_READ_ENGINE      1u
#define SK_ECC_DEC_READ_REPAIR      2u
#define SK_ECC_DEC_READ_PATROL      3u
#define SK_ECC_DEC_READ_EXIT        4u

/* CAPTURE_CLEAR */
#define SK_ECC_CAPTURE_CLEAR_FIRST      0x00000001u
#define SK_ECC_CAPTURE_CLEAR_LAST       0x00000002u
#define SK_ECC_CAPTURE_CLEAR_DEC_FIRST  0x00000004u
#define SK_ECC_CAPTURE_CLEAR_DEC_LAST   0x00000008u

#endif
