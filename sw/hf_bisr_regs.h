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

#endif /* HF_BISR_REGS_H */
