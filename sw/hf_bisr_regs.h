/* ----------------------------------------------------------------------------
 * hf_bisr_regs.h : Heathfield-BISR register offsets and fields
 * ------------------------------------------------------------------------- */

#ifndef HF_BISR_REGS_H
#define HF_BISR_REGS_H

/* =========================================================================
 * Identification
 * ======================================================================= */

#define HF_BISR_ID_VALUE                0x48464253u
#define HF_BISR_VERSION_VALUE           0x00010000u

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

#endif /* HF_BISR_REGS_H */
