/* Buttress-L2 register map: offsets from the APB base, field masks, shifts and reset values. */
#ifndef BT_L2_REGS_H
#define BT_L2_REGS_H

/* OFFSETS */
#define BT_L2_ID                    0x000u
#define BT_L2_CONFIG                0x004u
#define BT_L2_CTRL                  0x008u
#define BT_L2_STATUS                0x00Cu
#define BT_L2_WQ_THRESHOLD          0x010u
#define BT_L2_RETRY_LIMIT           0x014u
#define BT_L2_WINDOW                0x018u
#define BT_L2_MIGRATE_THRESHOLD     0x01Cu
#define BT_L2_GATE_IDLE             0x020u
#define BT_L2_SCRUB_INTERVAL        0x024u
#define BT_L2_INC                   0x028u
#define BT_L2_E_SRAM_RD             0x030u
#define BT_L2_E_SRAM_WR             0x034u
#define BT_L2_E_MRAM_RD             0x038u
#define BT_L2_E_MRAM_WR             0x03Cu
#define BT_L2_E_TAG_RD              0x040u
#define BT_L2_E_TAG_WR              0x044u
#define BT_L2_E_MEM_RD              0x048u
#define BT_L2_E_MEM_WR              0x04Cu
#define BT_L2_WAY_MASK(c)           (0x050u + 4u * (unsigned)(c))
#define BT_L2_MAINT_CMD             0x060u
#define BT_L2_MAINT_ADDR_LO         0x064u
#define BT_L2_MAINT_ADDR_HI         0x068u
#define BT_L2_PAIR_GATE             0x070u
#define BT_L2_PAIR_STATUS           0x074u
#define BT_L2_INT_STATUS            0x080u
#define BT_L2_INT_ENABLE            0x084u
#define BT_L2_ERR_ADDR_LO           0x090u
#define BT_L2_ERR_ADDR_HI           0x094u
#define BT_L2_ERR_INFO              0x098u
#define BT_L2_ERR_COUNT             0x09Cu
#define BT_L2_PRED_INDEX            0x0A0u
#define BT_L2_PRED_DATA0            0x0A4u
#define BT_L2_PRED_DATA1            0x0A8u
#define BT_L2_PRED_DATA2            0x0ACu
#define BT_L2_PERF(n)               (0x0C0u + 4u * (unsigned)(n))
#define BT_L2_EVENT_LO(n)           (0x100u + 8u * (unsigned)(n))
#define BT_L2_EVENT_HI(n)           (0x104u + 8u * (unsigned)(n))

/* RESET VALUES */
#define BT_L2_ID_VALUE                  0x42544C32u
#define BT_L2_CONFIG_VALUE(sets)        ((unsigned)(sets) | (4u << 16) | (16u << 20))
#define BT_L2_CTRL_RESET                0x00000000u
#define BT_L2_WQ_THRESHOLD_RESET        12u
#define BT_L2_RETRY_LIMIT_RESET         3u
#define BT_L2_WINDOW_RESET              20u
#define BT_L2_MIGRATE_THRESHOLD_RESET   3u
#define BT_L2_GATE_IDLE_RESET           64u
#define BT_L2_SCRUB_INTERVAL_RESET      0x00010000u
#define BT_L2_INC_RESET                 0x00030201u
#define BT_L2_E_SRAM_RD_RESET           180u
#define BT_L2_E_SRAM_WR_RESET           180u
#define BT_L2_E_MRAM_RD_RESET           80u
#define BT_L2_E_MRAM_WR_RESET           690u
#define BT_L2_E_TAG_RD_RESET            10u
#define BT_L2_E_TAG_WR_RESET            10u
#define BT_L2_E_MEM_RD_RESET            2000u
#define BT_L2_E_MEM_WR_RESET            2000u
#define BT_L2_WAY_MASK_RESET            0x0FFF000Fu

/* CONFIG */
#define BT_L2_CONFIG_SETS_SHIFT         0u
#define BT_L2_CONFIG_SETS_MASK          0x0000FFFFu
#define BT_L2_CONFIG_BANKS_SHIFT        16u
#define BT_L2_CONFIG_BANKS_MASK         0x000F0000u
#define BT_L2_CONFIG_WAYS_SHIFT         20u
#define BT_L2_CONFIG_WAYS_MASK          0x00F00000u

/* CTRL */
#define BT_L2_CTRL_PLACE_MODE           0x00000001u
#define BT_L2_CTRL_PREFETCH_EN          0x00000002u
#define BT_L2_CTRL_SCRUB_EN             0x00000004u
#define BT_L2_CTRL_CLOCK_GATE_EN        0x00000008u

/* STATUS */
#define BT_L2_STATUS_L2_READY           0x00000001u
#define BT_L2_STATUS_L2_RESTORED        0x00000002u
#define BT_L2_STATUS_MAINT_BUSY         0x00000004u
#define BT_L2_STATUS_PWR_BUSY           0x00000008u

/* THRESHOLDS AND TIMERS */
#define BT_L2_WQ_THRESHOLD_MASK         0x0000001Fu
#define BT_L2_RETRY_LIMIT_MASK          0x00000007u
#define BT_L2_WINDOW_MASK               0x000000FFu
#define BT_L2_MIGRATE_THRESHOLD_MASK    0x00000003u
#define BT_L2_GATE_IDLE_MASK            0x0000FFFFu
#define BT_L2_ENERGY_MASK               0x0000FFFFu

/* INC */
#define BT_L2_INC_RO_SHIFT              0u
#define BT_L2_INC_RO_MASK               0x000000FFu
#define BT_L2_INC_WO_SHIFT              8u
#define BT_L2_INC_WO_MASK               0x0000FF00u
#define BT_L2_INC_RW_SHIFT              16u
#define BT_L2_INC_RW_MASK               0x00FF0000u

/* WAY_MASK */
#define BT_L2_WAY_MASK_SRAM_SHIFT       0u
#define BT_L2_WAY_MASK_SRAM_MASK        0x0000000Fu
#define BT_L2_WAY_MASK_MRAM_SHIFT       16u
#define BT_L2_WAY_MASK_MRAM_MASK        0x0FFF0000u

/* MAINT */
#define BT_L2_MAINT_CMD_OP_SHIFT        0u
#define BT_L2_MAINT_CMD_OP_MASK         0x00000007u
#define BT_L2_MAINT_CMD_FLUSH_ALL       0x00000008u
#define BT_L2_MAINT_CMD_START           0x80000000u
#define BT_L2_MAINT_OP_CLEAN_SET_WAY        0u
#define BT_L2_MAINT_OP_CLEAN_INV_SET_WAY    1u
#define BT_L2_MAINT_OP_CLEAN_ADDR           2u
#define BT_L2_MAINT_OP_CLEAN_INV_ADDR       3u
#define BT_L2_MAINT_OP_INVALIDATE_SET_WAY   4u
#define BT_L2_MAINT_ADDR_LO_SET_SHIFT   0u
#define BT_L2_MAINT_ADDR_LO_SET_MASK    0x000003FFu
#define BT_L2_MAINT_ADDR_LO_WAY_SHIFT   16u
#define BT_L2_MAINT_ADDR_LO_WAY_MASK    0x000F0000u
#define BT_L2_MAINT_ADDR_HI_ADDR_MASK   0x000000FFu
#define BT_L2_MAINT_ADDR_HI_BANK_SHIFT  8u
#define BT_L2_MAINT_ADDR_HI_BANK_MASK   0x00000300u

/* PAIR_GATE AND PAIR_STATUS, bit 2*bank + pair */
#define BT_L2_PAIR_BIT(bank, pair)      (1u << (2u * (unsigned)(bank) + (unsigned)(pair)))
#define BT_L2_PAIR_MASK                 0x000000FFu

/* INT_STATUS AND INT_ENABLE */
#define BT_L2_INT_ECC_CORRECTED         0x00000001u
#define BT_L2_INT_ECC_UNCORRECTABLE     0x00000002u
#define BT_L2_INT_ECC_FATAL             0x00000004u
#define BT_L2_INT_AXI_WRITE_ERROR       0x00000008u
#define BT_L2_INT_RESTORE_ERROR         0x00000010u
#define BT_L2_INT_MAINT_DONE            0x00000020u
#define BT_L2_INT_COUNTER_OVERFLOW      0x00000040u
#define BT_L2_INT_MASK                  0x0000007Fu

/* ERROR LOG */
#define BT_L2_ERR_ADDR_LO_MASK          0xFFFFFFC0u
#define BT_L2_ERR_ADDR_HI_MASK          0x000000FFu
#define BT_L2_ERR_INFO_VALID            0x00000001u
#define BT_L2_ERR_INFO_TYPE_SHIFT       1u
#define BT_L2_ERR_INFO_TYPE_MASK        0x00000006u
#define BT_L2_ERR_INFO_STORE_SHIFT      3u
#define BT_L2_ERR_INFO_STORE_MASK       0x00000038u
#define BT_L2_ERR_INFO_WAY_SHIFT        6u
#define BT_L2_ERR_INFO_WAY_MASK         0x000003C0u
#define BT_L2_ERR_INFO_BANK_SHIFT       10u
#define BT_L2_ERR_INFO_BANK_MASK        0x00000C00u
#define BT_L2_ERR_INFO_SYNDROME_SHIFT   16u
#define BT_L2_ERR_INFO_SYNDROME_MASK    0xFFFF0000u
#define BT_L2_ERR_TYPE_CORRECTED        0u
#define BT_L2_ERR_TYPE_UNCORRECTABLE    1u
#define BT_L2_ERR_TYPE_FATAL            2u
#define BT_L2_ERR_STORE_TAG             0u
#define BT_L2_ERR_STORE_SNOOP_FILTER    1u
#define BT_L2_ERR_STORE_SRAM_DATA       2u
#define BT_L2_ERR_STORE_MRAM_DATA       3u
#define BT_L2_ERR_STORE_TAG_SHADOW      4u
#define BT_L2_ERR_COUNT_COUNT_MASK      0x0000FFFFu
#define BT_L2_ERR_COUNT_LOST            0x40000000u
#define BT_L2_ERR_COUNT_OVERFLOW        0x80000000u

/* PREDICTOR READ */
#define BT_L2_PRED_INDEX_MASK           0x000003FFu
#define BT_L2_PRED_DATA0_SRAM_WEIGHT_SHIFT  0u
#define BT_L2_PRED_DATA0_SRAM_WEIGHT_MASK   0x000000FFu
#define BT_L2_PRED_DATA0_MRAM_WEIGHT_SHIFT  8u
#define BT_L2_PRED_DATA0_MRAM_WEIGHT_MASK   0x0000FF00u
#define BT_L2_PRED_DATA0_DEAD_SHIFT         16u
#define BT_L2_PRED_DATA0_DEAD_MASK          0x00030000u
#define BT_L2_PRED_DATA0_TRAINED            0x00040000u
#define BT_L2_PRED_DATA0_COUNT_SHIFT        19u
#define BT_L2_PRED_DATA0_COUNT_MASK         0x07F80000u
#define BT_L2_PRED_DATA1_SRAM_SUM_MASK      0x000FFFFFu
#define BT_L2_PRED_DATA2_MRAM_SUM_MASK      0x000FFFFFu
#define BT_L2_PRED_DATA2_WRITES_SHIFT       20u
#define BT_L2_PRED_DATA2_WRITES_MASK        0x0FF00000u

/* EVENT COUNTERS
 * Read EVENT_LO(n) and then EVENT_HI(n) with no other event-counter access in between: the
 * EVENT_HI read returns the high word latched by the EVENT_LO read, so the pair is one 64-bit
 * value. A write replaces the strobed bytes of its half and keeps the events of its cycle. */
#define BT_L2_EVENT_READ_HIT_SRAM       0u
#define BT_L2_EVENT_READ_HIT_MRAM       1u
#define BT_L2_EVENT_WRITE_HIT_SRAM      2u
#define BT_L2_EVENT_WRITE_HIT_MRAM      3u
#define BT_L2_EVENT_DEMAND_MISS         4u
#define BT_L2_EVENT_WRITE_BACK          5u
#define BT_L2_EVENT_MEM_WRITE           6u
#define BT_L2_EVENT_SNOOP_SENT          7u
#define BT_L2_EVENT_BACK_INVALIDATION   8u
#define BT_L2_EVENT_MRAM_WRITE          9u
#define BT_L2_EVENT_MIGRATION           10u
#define BT_L2_EVENT_BYPASS              11u
#define BT_L2_EVENT_ECC_CORRECTED       12u
#define BT_L2_EVENT_ECC_UNCORRECTABLE   13u
#define BT_L2_EVENT_TAG_ACCESS          14u
#define BT_L2_EVENT_ENERGY_PJ           15u
#define BT_L2_EVENT_COUNTERS            16u

/* PERF COUNTERS, 32 bits, wrap without an interrupt */
#define BT_L2_PERF_ARRAY_STALL          0u
#define BT_L2_PERF_PLACE_STALL          1u
#define BT_L2_PERF_PREFETCH_ISSUED      2u
#define BT_L2_PERF_PREFETCH_DROPPED     3u
#define BT_L2_PERF_COUNTERS             4u

#endif
