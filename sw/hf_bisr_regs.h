/* ----------------------------------------------------------------------------
 * hf_bisr_regs.h : Heathfield-BISR register offsets and fields
 * ------------------------------------------------------------------------- */

#ifndef HF_BISR_REGS_H
#define HF_BISR_REGS_H

/* =========================================================================
 * Identification
 * ======================================================================= */

#define HF_BISR_ID_VALUE                0x48464253u
#define HF_BISR_VERSION_VALUE           0x00020000u

/* =========================================================================
 * Register offsets
 * ======================================================================= */

#define HF_BISR_ID                      0x000u
#define HF_BISR_VERSION                 0x004u
#define HF_BISR_ECC_CTRL                0x008u
#define HF_BISR_STATUS                  0x00Cu
#define HF_BISR_HOST_CE_COUNT           0x010u
#define HF_BISR_HOST_UE_COUNT           0x014u
#define HF_BISR_INIT_CTRL               0x018u
#define HF_BISR_REPAIR_CTRL             0x01Cu
#define HF_BISR_MARCH_CTRL              0x020u
#define HF_BISR_MARCH_STATUS            0x024u
#define HF_BISR_REMAP_INDEX             0x028u
#define HF_BISR_REMAP_ENTRY             0x02Cu
#define HF_BISR_REMAP_CHANGES           0x030u
#define HF_BISR_REMAP_ALLOC             0x034u
#define HF_BISR_REPAIR_COUNT            0x038u
#define HF_BISR_UNREPAIRED_COUNT        0x03Cu
#define HF_BISR_MARCH_FAIL_COUNT        0x040u
#define HF_BISR_DIAG_LAST               0x044u
#define HF_BISR_SCRUB_CTRL              0x048u
#define HF_BISR_SCRUB_STATUS            0x04Cu
#define HF_BISR_SCRUB_CE_COUNT          0x050u
#define HF_BISR_SCRUB_UE_COUNT          0x054u
#define HF_BISR_DEMAND_DROP_COUNT       0x058u
#define HF_BISR_EVENT_DROP_COUNT        0x05Cu
#define HF_BISR_DEFERRED_COUNT          0x060u
#define HF_BISR_IRQ_STATUS              0x064u
#define HF_BISR_IRQ_ENABLE              0x068u
#define HF_BISR_ERRLOG_STATUS           0x06Cu
#define HF_BISR_ERRLOG_DROP_COUNT       0x070u
#define HF_BISR_ERRLOG_DATA0            0x074u
#define HF_BISR_ERRLOG_DATA1            0x078u

/* =========================================================================
 * Fields
 * ======================================================================= */

/* ECC_CTRL */
#define HF_BISR_ECC_CTRL_DETECT_ONLY_SHIFT  0u
#define HF_BISR_ECC_CTRL_DETECT_ONLY_MASK   0x00000001u

/* STATUS */
#define HF_BISR_STATUS_INIT_DONE_SHIFT      0u
#define HF_BISR_STATUS_INIT_DONE_MASK       0x00000001u

/* HOST_CE_COUNT and HOST_UE_COUNT saturate, and any write clears them */
#define HF_BISR_HOST_CE_COUNT_VALUE_SHIFT   0u
#define HF_BISR_HOST_CE_COUNT_VALUE_MASK    0xFFFFFFFFu
#define HF_BISR_HOST_UE_COUNT_VALUE_SHIFT   0u
#define HF_BISR_HOST_UE_COUNT_VALUE_MASK    0xFFFFFFFFu

/* INIT_CTRL */
#define HF_BISR_INIT_CTRL_GO_SHIFT          0u
#define HF_BISR_INIT_CTRL_GO_MASK           0x00000001u

/* REPAIR_CTRL */
#define HF_BISR_REPAIR_CTRL_POLICY_SHIFT    0u
#define HF_BISR_REPAIR_CTRL_POLICY_MASK     0x00000001u
#define HF_BISR_POLICY_UE_ONLY              0u
#define HF_BISR_POLICY_SPARE_WHILE_LAST     1u

/* MARCH_CTRL */
#define HF_BISR_MARCH_CTRL_ENABLE_SHIFT     0u
#define HF_BISR_MARCH_CTRL_ENABLE_MASK      0x00000001u
#define HF_BISR_MARCH_CTRL_INTERVAL_SHIFT   8u
#define HF_BISR_MARCH_CTRL_INTERVAL_MASK    0xFFFFFF00u

/* MARCH_STATUS */
#define HF_BISR_MARCH_STATUS_BOOT_DONE_MASK 0x00000001u
#define HF_BISR_MARCH_STATUS_BOOT_RAN_MASK  0x00000002u
#define HF_BISR_MARCH_STATUS_PASSES_SHIFT   16u
#define HF_BISR_MARCH_STATUS_PASSES_MASK    0xFFFF0000u

/* REMAP_INDEX */
#define HF_BISR_REMAP_INDEX_BANK_SHIFT      0u
#define HF_BISR_REMAP_INDEX_BANK_MASK       0x00000007u
#define HF_BISR_REMAP_INDEX_ENTRY_SHIFT     8u
#define HF_BISR_REMAP_INDEX_ENTRY_MASK      0x00003F00u

/* REMAP_ENTRY; RC2F and RC1F are signed bytes */
#define HF_BISR_REMAP_ENTRY_ROW_SHIFT       0u
#define HF_BISR_REMAP_ENTRY_ROW_MASK        0x00000FFFu
#define HF_BISR_REMAP_ENTRY_STATE_SHIFT     12u
#define HF_BISR_REMAP_ENTRY_STATE_MASK      0x00003000u
#define HF_BISR_REMAP_STATE_FREE            0u
#define HF_BISR_REMAP_STATE_VALID           1u
#define HF_BISR_REMAP_STATE_RETIRED         2u
#define HF_BISR_REMAP_ENTRY_MULTI_MASK      0x00004000u
#define HF_BISR_REMAP_ENTRY_CANCEL_MASK     0x00008000u
#define HF_BISR_REMAP_ENTRY_RC2F_SHIFT      16u
#define HF_BISR_REMAP_ENTRY_RC2F_MASK       0x00FF0000u
#define HF_BISR_REMAP_ENTRY_RC1F_SHIFT      24u
#define HF_BISR_REMAP_ENTRY_RC1F_MASK       0xFF000000u

/* REMAP_CHANGES */
#define HF_BISR_REMAP_CHANGES_MASK          0x0000FFFFu

/* REMAP_ALLOC */
#define HF_BISR_REMAP_ALLOC_ROW_SHIFT       0u
#define HF_BISR_REMAP_ALLOC_ROW_MASK        0x00000FFFu
#define HF_BISR_REMAP_ALLOC_BANK_SHIFT      12u
#define HF_BISR_REMAP_ALLOC_BANK_MASK       0x00007000u
#define HF_BISR_REMAP_ALLOC_MULTI_MASK      0x00010000u
#define HF_BISR_REMAP_ALLOC_BUSY_MASK       0x80000000u

/* DIAG_LAST */
#define HF_BISR_DIAG_LAST_BANK_SHIFT        0u
#define HF_BISR_DIAG_LAST_BANK_MASK         0x00000007u
#define HF_BISR_DIAG_LAST_ROW_SHIFT         4u
#define HF_BISR_DIAG_LAST_ROW_MASK          0x0000FFF0u
#define HF_BISR_DIAG_LAST_COUNT_SHIFT       16u
#define HF_BISR_DIAG_LAST_COUNT_MASK        0x007F0000u
#define HF_BISR_DIAG_LAST_CLASS_SHIFT       24u
#define HF_BISR_DIAG_LAST_CLASS_MASK        0x03000000u

/* SCRUB_CTRL */
#define HF_BISR_SCRUB_CTRL_PATROL_EN_MASK   0x00000001u
#define HF_BISR_SCRUB_CTRL_DEMAND_EN_MASK   0x00000002u
#define HF_BISR_SCRUB_CTRL_INTERVAL_SHIFT   8u
#define HF_BISR_SCRUB_CTRL_INTERVAL_MASK    0xFFFFFF00u
#define HF_BISR_SCRUB_CTRL_RESET            0x00040003u

/* SCRUB_STATUS */
#define HF_BISR_SCRUB_STATUS_PASSES_SHIFT   16u
#define HF_BISR_SCRUB_STATUS_PASSES_MASK    0xFFFF0000u

/* IRQ_STATUS and IRQ_ENABLE; IRQ_STATUS clears on a write of one */
#define HF_BISR_IRQ_HOST_UE                 0x00000001u
#define HF_BISR_IRQ_UNREPAIRED              0x00000002u
#define HF_BISR_IRQ_DEFERRED                0x00000004u
#define HF_BISR_IRQ_LOG_OVERFLOW            0x00000008u
#define HF_BISR_IRQ_LOG_PENDING             0x00000010u
#define HF_BISR_IRQ_SCRUB_UE                0x00000020u
#define HF_BISR_IRQ_REPAIRED                0x00000040u
#define HF_BISR_IRQ_MARCH_FAIL              0x00000080u
#define HF_BISR_IRQ_FAULT_FULL              0x00000100u
#define HF_BISR_IRQ_ALL                     0x000001FFu
#define HF_BISR_IRQ_ENABLE_RESET            HF_BISR_IRQ_UNREPAIRED

/* ERRLOG_STATUS */
#define HF_BISR_ERRLOG_STATUS_LEVEL_MASK    0x0000003Fu
#define HF_BISR_ERRLOG_DEPTH                32u

/* ERRLOG_DATA0 */
#define HF_BISR_ERRLOG_KIND_SHIFT           0u
#define HF_BISR_ERRLOG_KIND_MASK            0x0000000Fu
#define HF_BISR_ERRLOG_BANK_SHIFT           4u
#define HF_BISR_ERRLOG_BANK_MASK            0x00000070u
#define HF_BISR_ERRLOG_SPARE_MASK           0x00000080u
#define HF_BISR_ERRLOG_ROW_SHIFT            8u
#define HF_BISR_ERRLOG_ROW_MASK             0x000FFF00u
#define HF_BISR_ERRLOG_BIT_SHIFT            20u
#define HF_BISR_ERRLOG_BIT_MASK             0x07F00000u

/* ERRLOG_DATA1; the read removes the record */
#define HF_BISR_ERRLOG_SYNDROME_SHIFT       0u
#define HF_BISR_ERRLOG_SYNDROME_MASK        0x000000FFu
#define HF_BISR_ERRLOG_COUNT_SHIFT          8u
#define HF_BISR_ERRLOG_COUNT_MASK           0x0000FF00u
#define HF_BISR_ERRLOG_ENTRY_SHIFT          16u
#define HF_BISR_ERRLOG_ENTRY_MASK           0x003F0000u

/* ERRLOG kinds */
#define HF_BISR_LOG_HOST_CE                 1u
#define HF_BISR_LOG_HOST_UE                 2u
#define HF_BISR_LOG_SCRUB_CE                3u
#define HF_BISR_LOG_SCRUB_UE                4u
#define HF_BISR_LOG_SCRUB_RECUR             5u
#define HF_BISR_LOG_MARCH                   6u
#define HF_BISR_LOG_BOOT                    7u
#define HF_BISR_LOG_REPAIRED                8u
#define HF_BISR_LOG_UNREPAIRED              9u
#define HF_BISR_LOG_DEFERRED                10u

#endif /* HF_BISR_REGS_H */
