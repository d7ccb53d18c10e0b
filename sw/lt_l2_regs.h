/* Latur-L2 register map */
#ifndef LT_L2_REGS_H
#define LT_L2_REGS_H

/* Identification and configuration */
#define LT_REG_ID                     0x000u
#define LT_REG_VERSION                0x004u
#define LT_REG_CONFIG                 0x008u
#define LT_REG_CTRL                   0x00Cu
#define LT_REG_STATUS                 0x010u

/* Interrupts and protocol errors */
#define LT_REG_IRQ_STATUS             0x014u
#define LT_REG_IRQ_ENABLE             0x018u
#define LT_REG_PROT_ERR_STATUS        0x01Cu
#define LT_REG_PROT_ERR_INFO          0x020u

/* Partitioning */
#define LT_REG_CORE_PART_BASE         0x040u
#define LT_REG_PART_OVERRIDE_BASE     0x060u
#define LT_REG_PART_FLOOR_BASE        0x080u
#define LT_REG_PART_EPOCH             0x0A0u
#define LT_REG_PART_STATUS            0x0A4u
#define LT_REG_UMON_DROPS             0x0A8u
#define LT_REG_STASH_CTRL             0x0ACu
#define LT_REG_PREF_CTRL_BASE         0x0C0u
#define LT_REG_PREF_DISTANCE_BASE     0x0E0u
#define LT_REG_EFF_MASK_BASE          0x100u

/* Reliability */
#define LT_REG_SCRUB_CTRL             0x180u
#define LT_REG_CE_THRESHOLD           0x184u
#define LT_REG_WAY_ENABLE_BASE        0x190u
#define LT_REG_ERRLOG_STATUS          0x1A0u
#define LT_REG_ERRLOG_DATA0           0x1A4u
#define LT_REG_ERRLOG_DATA1           0x1A8u
#define LT_REG_ERRLOG_POP             0x1ACu

/* Maintenance */
#define LT_REG_MAINT_CMD              0x1C0u
#define LT_REG_MAINT_ADDR_LO          0x1C4u
#define LT_REG_MAINT_ADDR_HI          0x1C8u
#define LT_REG_MAINT_SETWAY           0x1CCu
#define LT_REG_MAINT_STATUS           0x1D0u

/* Counters */
#define LT_REG_PART_COUNTER_BASE      0x200u
#define LT_REG_COUNTER_CTRL           0x280u
#define LT_REG_CE_COUNT_BASE          0x300u
#define LT_REG_STASH_COUNTER_BASE     0x400u
#define LT_REG_PREF_COUNTER_BASE      0x500u

/* Indexed registers */
#define LT_REG_CORE_PART(core)        (LT_REG_CORE_PART_BASE + 4u * (core))
#define LT_REG_PART_OVERRIDE(part)    (LT_REG_PART_OVERRIDE_BASE + 4u * (part))
#define LT_REG_PART_FLOOR(part)       (LT_REG_PART_FLOOR_BASE + 4u * (part))
#define LT_REG_EFF_MASK(bank, part)   (LT_REG_EFF_MASK_BASE + 32u * (bank) + 4u * (part))
#define LT_REG_WAY_ENABLE(bank)       (LT_REG_WAY_ENABLE_BASE + 4u * (bank))
#define LT_REG_PART_COUNTER(part, kind) (LT_REG_PART_COUNTER_BASE + 16u * (part) + (kind))
#define LT_REG_CE_COUNT(bank, way)    (LT_REG_CE_COUNT_BASE + 16u * (bank) + 4u * ((way) / 4u))
#define LT_REG_STASH_COUNTER(part, kind) (LT_REG_STASH_COUNTER_BASE + 16u * (part) + (kind))
#define LT_REG_PREF_CTRL(part)        (LT_REG_PREF_CTRL_BASE + 4u * (part))
#define LT_REG_PREF_DISTANCE(part)    (LT_REG_PREF_DISTANCE_BASE + 4u * (part))
#define LT_REG_PREF_COUNTER(part, kind) (LT_REG_PREF_COUNTER_BASE + 32u * (part) + (kind))

/* Counter kinds */
#define LT_CNT_HITS                   0x0u
#define LT_CNT_MISSES                 0x4u
#define LT_CNT_EVICTED_BY_OTHERS      0x8u
#define LT_CNT_EVICTED_OTHERS         0xCu

/* Stash counter kinds */
#define LT_CNT_STASH_FILLED           0x0u
#define LT_CNT_STASH_PRESENT          0x4u
#define LT_CNT_STASH_DROPPED          0x8u

/* Prefetch counter kinds */
#define LT_CNT_PREF_FILLED            0x00u
#define LT_CNT_PREF_PRESENT           0x04u
#define LT_CNT_PREF_DROPPED           0x08u
#define LT_CNT_PREF_FIRST_HIT         0x0Cu
#define LT_CNT_PREF_REPORTS_DROPPED   0x10u

/* Register values */
#define LT_ID_VALUE                   0x4C544C32u
#define LT_VERSION_VALUE              0x00010002u

/* CONFIG */
#define LT_CONFIG_CORES_SHIFT         0
#define LT_CONFIG_CORES_MASK          (0xFu << LT_CONFIG_CORES_SHIFT)
#define LT_CONFIG_WAYS_SHIFT          4
#define LT_CONFIG_WAYS_MASK           (0x1Fu << LT_CONFIG_WAYS_SHIFT)
#define LT_CONFIG_BANKS_SHIFT         12
#define LT_CONFIG_BANKS_MASK          (0x7u << LT_CONFIG_BANKS_SHIFT)
#define LT_CONFIG_SETS_LOG2_SHIFT     16
#define LT_CONFIG_SETS_LOG2_MASK      (0xFu << LT_CONFIG_SETS_LOG2_SHIFT)
#define LT_CONFIG_MSHRS_SHIFT         20
#define LT_CONFIG_MSHRS_MASK          (0x1Fu << LT_CONFIG_MSHRS_SHIFT)
#define LT_CONFIG_PA_WIDTH_SHIFT      26
#define LT_CONFIG_PA_WIDTH_MASK       (0x3Fu << LT_CONFIG_PA_WIDTH_SHIFT)

/* CTRL */
#define LT_CTRL_PART_EN_SHIFT         0
#define LT_CTRL_PART_EN_MASK          (1u << LT_CTRL_PART_EN_SHIFT)
#define LT_CTRL_UMON_EN_SHIFT         1
#define LT_CTRL_UMON_EN_MASK          (1u << LT_CTRL_UMON_EN_SHIFT)

/* STATUS */
#define LT_STATUS_INIT_DONE_SHIFT     0
#define LT_STATUS_INIT_DONE_MASK      (1u << LT_STATUS_INIT_DONE_SHIFT)
#define LT_STATUS_FCOH_REQ_SHIFT      1
#define LT_STATUS_FCOH_REQ_MASK       (1u << LT_STATUS_FCOH_REQ_SHIFT)
#define LT_STATUS_FCOH_ACK_SHIFT      2
#define LT_STATUS_FCOH_ACK_MASK       (1u << LT_STATUS_FCOH_ACK_SHIFT)
#define LT_STATUS_MAINT_BUSY_SHIFT    3
#define LT_STATUS_MAINT_BUSY_MASK     (1u << LT_STATUS_MAINT_BUSY_SHIFT)
#define LT_STATUS_PART_BUSY_SHIFT     4
#define LT_STATUS_PART_BUSY_MASK      (1u << LT_STATUS_PART_BUSY_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE */
#define LT_IRQ_CORRECTABLE_SHIFT      0
#define LT_IRQ_CORRECTABLE_MASK       (1u << LT_IRQ_CORRECTABLE_SHIFT)
#define LT_IRQ_UE_RECOVERED_SHIFT     1
#define LT_IRQ_UE_RECOVERED_MASK      (1u << LT_IRQ_UE_RECOVERED_SHIFT)
#define LT_IRQ_UE_POISONED_SHIFT      2
#define LT_IRQ_UE_POISONED_MASK       (1u << LT_IRQ_UE_POISONED_SHIFT)
#define LT_IRQ_UE_UNCONTAINED_SHIFT   3
#define LT_IRQ_UE_UNCONTAINED_MASK    (1u << LT_IRQ_UE_UNCONTAINED_SHIFT)
#define LT_IRQ_PROTOCOL_SHIFT         4
#define LT_IRQ_PROTOCOL_MASK          (1u << LT_IRQ_PROTOCOL_SHIFT)
#define LT_IRQ_WAY_DISABLED_SHIFT     5
#define LT_IRQ_WAY_DISABLED_MASK      (1u << LT_IRQ_WAY_DISABLED_SHIFT)
#define LT_IRQ_LOG_OVERFLOW_SHIFT     6
#define LT_IRQ_LOG_OVERFLOW_MASK      (1u << LT_IRQ_LOG_OVERFLOW_SHIFT)
#define LT_IRQ_MAINT_DONE_SHIFT       7
#define LT_IRQ_MAINT_DONE_MASK        (1u << LT_IRQ_MAINT_DONE_SHIFT)
#define LT_IRQ_ALL_MASK               0xFFu

/* PROT_ERR_STATUS */
#define LT_PROT_FUP_NO_ENTRY_SHIFT    0
#define LT_PROT_FUP_NO_ENTRY_MASK     (1u << LT_PROT_FUP_NO_ENTRY_SHIFT)
#define LT_PROT_COMP_NO_ENTRY_SHIFT   1
#define LT_PROT_COMP_NO_ENTRY_MASK    (1u << LT_PROT_COMP_NO_ENTRY_SHIFT)
#define LT_PROT_PACK_NO_ENTRY_SHIFT   2
#define LT_PROT_PACK_NO_ENTRY_MASK    (1u << LT_PROT_PACK_NO_ENTRY_SHIFT)
#define LT_PROT_FUP_BAD_BEAT_SHIFT    3
#define LT_PROT_FUP_BAD_BEAT_MASK     (1u << LT_PROT_FUP_BAD_BEAT_SHIFT)
#define LT_PROT_STASH_BAD_PART_SHIFT  4
#define LT_PROT_STASH_BAD_PART_MASK   (1u << LT_PROT_STASH_BAD_PART_SHIFT)

/* PROT_ERR_INFO */
#define LT_PROT_INFO_ID_SHIFT         0
#define LT_PROT_INFO_ID_MASK          (0xFFu << LT_PROT_INFO_ID_SHIFT)
#define LT_PROT_INFO_CORE_SHIFT       8
#define LT_PROT_INFO_CORE_MASK        (0x7u << LT_PROT_INFO_CORE_SHIFT)
#define LT_PROT_INFO_CAUSE_SHIFT      12
#define LT_PROT_INFO_CAUSE_MASK       (0x7u << LT_PROT_INFO_CAUSE_SHIFT)
#define LT_PROT_INFO_VALID_SHIFT      31
#define LT_PROT_INFO_VALID_MASK       (1u << LT_PROT_INFO_VALID_SHIFT)

/* CORE_PART */
#define LT_CORE_PART_SHIFT            0
#define LT_CORE_PART_MASK             (0x7u << LT_CORE_PART_SHIFT)

/* PART_OVERRIDE */
#define LT_OVERRIDE_MASK_SHIFT        0
#define LT_OVERRIDE_MASK_MASK         (0xFFFFu << LT_OVERRIDE_MASK_SHIFT)
#define LT_OVERRIDE_EN_SHIFT          31
#define LT_OVERRIDE_EN_MASK           (1u << LT_OVERRIDE_EN_SHIFT)

/* PART_FLOOR */
#define LT_FLOOR_SHIFT                0
#define LT_FLOOR_MASK                 (0x1Fu << LT_FLOOR_SHIFT)
#define LT_FLOOR_RESET                1u

/* PART_EPOCH */
#define LT_EPOCH_RESET                0x00100000u
#define LT_EPOCH_MIN                  1024u

/* PART_STATUS */
#define LT_PART_STATUS_FALLBACK_SHIFT 0
#define LT_PART_STATUS_FALLBACK_MASK  (0xFFu << LT_PART_STATUS_FALLBACK_SHIFT)
#define LT_PART_STATUS_EPOCHS_SHIFT   16
#define LT_PART_STATUS_EPOCHS_MASK    (0xFFFFu << LT_PART_STATUS_EPOCHS_SHIFT)

/* EFF_MASK and WAY_ENABLE */
#define LT_WAY_MASK_SHIFT             0
#define LT_WAY_MASK_MASK              (0xFFFFu << LT_WAY_MASK_SHIFT)

/* SCRUB_CTRL */
#define LT_SCRUB_EN_SHIFT             0
#define LT_SCRUB_EN_MASK              (1u << LT_SCRUB_EN_SHIFT)
#define LT_SCRUB_INTERVAL_SHIFT       16
#define LT_SCRUB_INTERVAL_MASK        (0xFFFFu << LT_SCRUB_INTERVAL_SHIFT)
#define LT_SCRUB_INTERVAL_RESET       0x0100u

/* CE_THRESHOLD and CE_COUNT */
#define LT_CE_THRESHOLD_SHIFT         0
#define LT_CE_THRESHOLD_MASK          (0xFFu << LT_CE_THRESHOLD_SHIFT)
#define LT_CE_COUNT_SHIFT(way)        (8u * ((way) % 4u))
#define LT_CE_COUNT_MASK(way)         (0xFFu << LT_CE_COUNT_SHIFT(way))

/* ERRLOG_STATUS */
#define LT_ERRLOG_DEPTH               8u
#define LT_ERRLOG_COUNT_SHIFT         0
#define LT_ERRLOG_COUNT_MASK          (0xFu << LT_ERRLOG_COUNT_SHIFT)
#define LT_ERRLOG_OVERFLOW_SHIFT      8
#define LT_ERRLOG_OVERFLOW_MASK       (1u << LT_ERRLOG_OVERFLOW_SHIFT)

/* ERRLOG_DATA0 */
#define LT_ERRLOG_CLASS_SHIFT         0
#define LT_ERRLOG_CLASS_MASK          (0x7u << LT_ERRLOG_CLASS_SHIFT)
#define LT_ERRLOG_ARRAY_SHIFT         4
#define LT_ERRLOG_ARRAY_MASK          (0x7u << LT_ERRLOG_ARRAY_SHIFT)
#define LT_ERRLOG_BANK_SHIFT          8
#define LT_ERRLOG_BANK_MASK           (0x3u << LT_ERRLOG_BANK_SHIFT)
#define LT_ERRLOG_WAY_SHIFT           12
#define LT_ERRLOG_WAY_MASK            (0xFu << LT_ERRLOG_WAY_SHIFT)
#define LT_ERRLOG_WORD_SHIFT          16
#define LT_ERRLOG_WORD_MASK           (0x7u << LT_ERRLOG_WORD_SHIFT)
#define LT_ERRLOG_VALID_SHIFT         31
#define LT_ERRLOG_VALID_MASK          (1u << LT_ERRLOG_VALID_SHIFT)

/* ERRLOG_DATA1 */
#define LT_ERRLOG_SET_SHIFT           0
#define LT_ERRLOG_SET_MASK            (0x1FFu << LT_ERRLOG_SET_SHIFT)
#define LT_ERRLOG_SYNDROME_SHIFT      16
#define LT_ERRLOG_SYNDROME_MASK       (0xFFu << LT_ERRLOG_SYNDROME_SHIFT)

/* Error classes */
#define LT_ERR_CORRECTABLE            0u
#define LT_ERR_UE_RECOVERED           1u
#define LT_ERR_UE_POISONED            2u
#define LT_ERR_UE_UNCONTAINED         3u
#define LT_ERR_WAY_DISABLED           4u

/* Error arrays */
#define LT_ARR_TAG                    0u
#define LT_ARR_DIR                    1u
#define LT_ARR_PLRU                   2u
#define LT_ARR_DATA                   3u
#define LT_ARR_TAG_AND_DIR            4u
#define LT_ARR_PAYLOAD                5u
#define LT_ARR_SHADOW                 6u

/* MAINT_CMD */
#define LT_MAINT_OP_SHIFT             0
#define LT_MAINT_OP_MASK              (0x7u << LT_MAINT_OP_SHIFT)
#define LT_MAINT_PART_SHIFT           4
#define LT_MAINT_PART_MASK            (0x7u << LT_MAINT_PART_SHIFT)
#define LT_MAINT_START_SHIFT          31
#define LT_MAINT_START_MASK           (1u << LT_MAINT_START_SHIFT)
#define LT_MAINT_CLEAN_ADDR           0u
#define LT_MAINT_CLEAN_INV_ADDR       1u
#define LT_MAINT_CLEAN_SETWAY         2u
#define LT_MAINT_CLEAN_INV_SETWAY     3u
#define LT_MAINT_FLUSH_PART           4u

/* MAINT_ADDR_HI */
#define LT_MAINT_ADDR_HI_SHIFT        0
#define LT_MAINT_ADDR_HI_MASK         (0xFFFFu << LT_MAINT_ADDR_HI_SHIFT)

/* MAINT_SETWAY */
#define LT_MAINT_SET_SHIFT            0
#define LT_MAINT_SET_MASK             (0x1FFu << LT_MAINT_SET_SHIFT)
#define LT_MAINT_WAY_SHIFT            16
#define LT_MAINT_WAY_MASK             (0xFu << LT_MAINT_WAY_SHIFT)
#define LT_MAINT_BANK_SHIFT           24
#define LT_MAINT_BANK_MASK            (0x3u << LT_MAINT_BANK_SHIFT)

/* MAINT_STATUS */
#define LT_MAINT_STATUS_BUSY_SHIFT    0
#define LT_MAINT_STATUS_BUSY_MASK     (1u << LT_MAINT_STATUS_BUSY_SHIFT)
#define LT_MAINT_STATUS_DONE_SHIFT    1
#define LT_MAINT_STATUS_DONE_MASK     (1u << LT_MAINT_STATUS_DONE_SHIFT)
#define LT_MAINT_STATUS_REJECTED_SHIFT 2
#define LT_MAINT_STATUS_REJECTED_MASK (1u << LT_MAINT_STATUS_REJECTED_SHIFT)
#define LT_MAINT_STATUS_WRITEBACKS_SHIFT 16
#define LT_MAINT_STATUS_WRITEBACKS_MASK (0xFFFFu << LT_MAINT_STATUS_WRITEBACKS_SHIFT)

/* STASH_CTRL */
#define LT_STASH_ENABLE_SHIFT         0
#define LT_STASH_ENABLE_MASK          (0xFFu << LT_STASH_ENABLE_SHIFT)
#define LT_STASH_ENABLE(part)         (1u << (LT_STASH_ENABLE_SHIFT + (part)))

/* PREF_CTRL */
#define LT_PREF_EN_SHIFT              0
#define LT_PREF_EN_MASK               (1u << LT_PREF_EN_SHIFT)
#define LT_PREF_MAX_SHIFT             8
#define LT_PREF_MAX_MASK              (0x1Fu << LT_PREF_MAX_SHIFT)
#define LT_PREF_DIST_MAX              31u

/* PREF_DISTANCE */
#define LT_PREF_DISTANCE_SHIFT        0
#define LT_PREF_DISTANCE_MASK         (0x1Fu << LT_PREF_DISTANCE_SHIFT)
#define LT_PREF_STEP_SHIFT            8
#define LT_PREF_STEP_MASK             (0x3u << LT_PREF_STEP_SHIFT)
#define LT_PREF_STEP_FULL             0u
#define LT_PREF_STEP_HALF             1u
#define LT_PREF_STEP_QUARTER          2u
#define LT_PREF_STEP_ZERO             3u

/* COUNTER_CTRL */
#define LT_COUNTER_CLEAR_SHIFT        0
#define LT_COUNTER_CLEAR_MASK         (1u << LT_COUNTER_CLEAR_SHIFT)
#define LT_COUNTER_FREEZE_SHIFT       1
#define LT_COUNTER_FREEZE_MASK        (1u << LT_COUNTER_FREEZE_SHIFT)

#endif
