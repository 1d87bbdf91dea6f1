/* ============================================================================
 * bng_regs.h : Bingen-SCL registers and result records
 * ============================================================================ */

#ifndef BNG_REGS_H
#define BNG_REGS_H

#include <stdint.h>

/* ============================================================================
 * Identification
 * ============================================================================ */

#define BNG_ID_VALUE                0x424E4753u
#define BNG_VERSION                 0x0100u

/* ============================================================================
 * Register offsets (bytes)
 * ============================================================================ */

#define BNG_REG_ID                  0x000u
#define BNG_REG_BUILD               0x004u
#define BNG_REG_CTRL                0x008u
#define BNG_REG_GO                  0x00Cu
#define BNG_REG_STATUS              0x010u
#define BNG_REG_IRQ_STATUS          0x014u
#define BNG_REG_IRQ_ENABLE          0x018u
#define BNG_REG_OCCASION            0x01Cu
#define BNG_REG_CCE_LLRS            0x020u
#define BNG_REG_N_CCE               0x024u
#define BNG_REG_FILL_LEN0           0x028u
#define BNG_REG_FILL_LEN1           0x02Cu
#define BNG_REG_SIZE0               0x030u
#define BNG_REG_RNTI0               0x040u
#define BNG_REG_SCAN_AL_MASK        0x050u
#define BNG_REG_SCAN_SIZE_MASK      0x054u
#define BNG_REG_SCAN_THRESHOLD      0x058u
#define BNG_REG_SCAN_START          0x05Cu
#define BNG_REG_RING_BASE           0x060u
#define BNG_REG_RING_SIZE           0x064u
#define BNG_REG_RING_WR             0x068u
#define BNG_REG_RING_RD             0x06Cu
#define BNG_REG_RING_WATERMARK      0x070u
#define BNG_REG_CNT_DECODES         0x080u
#define BNG_REG_CNT_EARLY           0x084u
#define BNG_REG_CNT_SKIPPED         0x088u
#define BNG_REG_CNT_DETECTIONS      0x08Cu
#define BNG_REG_CNT_DROPPED         0x090u
#define BNG_REG_CNT_ABANDONED       0x094u
#define BNG_REG_CAND0               0x100u

#define BNG_REG_FILL_LEN(n)         (BNG_REG_FILL_LEN0 + 4u * (uint32_t)(n))
#define BNG_REG_SIZE(n)             (BNG_REG_SIZE0 + 4u * (uint32_t)(n))
#define BNG_REG_RNTI(n)             (BNG_REG_RNTI0 + 4u * (uint32_t)(n))
#define BNG_REG_CAND(n)             (BNG_REG_CAND0 + 4u * (uint32_t)(n))

/* ============================================================================
 * Reset values
 * ============================================================================ */

#define BNG_RESET_STATUS            0x00000C00u
#define BNG_RESET_CCE_LLRS          108u
#define BNG_RESET_SIZE              12u
#define BNG_RESET_SCAN_AL_MASK      0x1Fu
#define BNG_RESET_SCAN_SIZE_MASK    0x1u
#define BNG_RESET_SCAN_START        0x1000u

/* ============================================================================
 * Sizes and ranges
 * ============================================================================ */

#define BNG_NUM_CAND                48u
#define BNG_NUM_SIZES               4u
#define BNG_NUM_RNTI                4u
#define BNG_NUM_BUFS                2u
#define BNG_NUM_CORES_MAX           2u
#define BNG_SCAN_JOBS               96u
#define BNG_END_QUEUE_DEPTH         4u
#define BNG_STORE_LLRS              16384u
#define BNG_A_MIN                   12u
#define BNG_A_MAX                   140u
#define BNG_CRC_LEN                 24u
#define BNG_AL_LOG2_MAX             4u
#define BNG_N_CCE_MAX               135u
#define BNG_CCE_LLRS_MIN            16u
#define BNG_CCE_LLRS_MAX            128u
#define BNG_CCE_LLRS_STEP           4u
#define BNG_RECORD_BYTES            64u
#define BNG_RECORD_WORDS            16u

/* ============================================================================
 * BUILD
 * ============================================================================ */

#define BNG_BUILD_SCAN_SHIFT        0u
#define BNG_BUILD_SCAN_MASK         0x00000001u
#define BNG_BUILD_CORES_SHIFT       1u
#define BNG_BUILD_CORES_MASK        0x0000000Eu
#define BNG_BUILD_VERSION_SHIFT     16u
#define BNG_BUILD_VERSION_MASK      0xFFFF0000u

#define BNG_BUILD_UE                0u
#define BNG_BUILD_SCAN              1u

/* ============================================================================
 * CTRL
 * ============================================================================ */

#define BNG_CTRL_ABORT              (1u << 0)
#define BNG_CTRL_HALT               (1u << 1)
#define BNG_CTRL_DISCARD0           (1u << 2)
#define BNG_CTRL_DISCARD1           (1u << 3)
#define BNG_CTRL_DISCARD(n)         (1u << (2u + (uint32_t)(n)))

/* ============================================================================
 * GO
 * ============================================================================ */

#define BNG_GO_BUFFER_SHIFT         0u
#define BNG_GO_BUFFER_MASK          0x00000001u
#define BNG_GO_REUSE                (1u << 1)

/* ============================================================================
 * STATUS
 * ============================================================================ */

#define BNG_STATUS_BUSY             (1u << 0)
#define BNG_STATUS_PENDING          (1u << 1)
#define BNG_STATUS_VALID0           (1u << 2)
#define BNG_STATUS_VALID1           (1u << 3)
#define BNG_STATUS_OWNED0           (1u << 4)
#define BNG_STATUS_OWNED1           (1u << 5)
#define BNG_STATUS_FILL_DONE0       (1u << 6)
#define BNG_STATUS_FILL_DONE1       (1u << 7)
#define BNG_STATUS_FILLING0         (1u << 8)
#define BNG_STATUS_FILLING1         (1u << 9)
#define BNG_STATUS_AXI_IDLE         (1u << 10)
#define BNG_STATUS_RING_FULL        (1u << 11)
#define BNG_STATUS_GO_FULL          (1u << 12)
#define BNG_STATUS_HALTED           (1u << 13)

#define BNG_STATUS_VALID(n)         (1u << (2u + (uint32_t)(n)))
#define BNG_STATUS_OWNED(n)         (1u << (4u + (uint32_t)(n)))
#define BNG_STATUS_FILL_DONE(n)     (1u << (6u + (uint32_t)(n)))
#define BNG_STATUS_FILLING(n)       (1u << (8u + (uint32_t)(n)))

/* ============================================================================
 * IRQ_STATUS and IRQ_ENABLE
 * ============================================================================ */

/* WATERMARK is a level and cannot be cleared by a write */
#define BNG_IRQ_OCC_DONE            (1u << 0)
#define BNG_IRQ_WATERMARK           (1u << 1)
#define BNG_IRQ_ERROR               (1u << 2)
#define BNG_IRQ_OVERFLOW            (1u << 3)
#define BNG_IRQ_DROPPED             (1u << 4)
#define BNG_IRQ_ALL                 0x0000001Fu
#define BNG_IRQ_W1C                 0x0000001Du

/* ============================================================================
 * OCCASION, CCE_LLRS, N_CCE, FILL_LEN, SIZE
 * ============================================================================ */

#define BNG_OCCASION_MASK           0x0000FFFFu
#define BNG_CCE_LLRS_MASK           0x000000FFu
#define BNG_N_CCE_MASK              0x000000FFu
#define BNG_FILL_LEN_MASK           0x00007FFFu
#define BNG_SIZE_MASK               0x000000FFu

/* ============================================================================
 * RNTIn (ue build only)
 * ============================================================================ */

#define BNG_RNTI_VALUE_SHIFT        0u
#define BNG_RNTI_VALUE_MASK         0x0000FFFFu
#define BNG_RNTI_VALID              (1u << 31)

/* ============================================================================
 * Scan registers (scan build only)
 * ============================================================================ */

#define BNG_SCAN_AL_MASK_MASK       0x0000001Fu
#define BNG_SCAN_SIZE_MASK_MASK     0x0000000Fu
#define BNG_SCAN_THRESHOLD_MASK     0x00007FFFu

#define BNG_SCAN_POS_SIZE_SHIFT     0u
#define BNG_SCAN_POS_SIZE_MASK      0x00000003u
#define BNG_SCAN_POS_CCE_SHIFT      2u
#define BNG_SCAN_POS_CCE_MASK       0x000003FCu
#define BNG_SCAN_POS_AL_SHIFT       10u
#define BNG_SCAN_POS_AL_MASK        0x00001C00u
#define BNG_SCAN_POS_MASK           0x00001FFFu

/* First position of the scan order: AL 16, CCE 0, size 0 */
#define BNG_SCAN_POS_FIRST          0x00001000u

/* ============================================================================
 * Ring registers
 * ============================================================================ */

#define BNG_RING_BASE_MASK          0xFFFFFFC0u
#define BNG_RING_SIZE_MASK          0x0000FFFFu
#define BNG_RING_WATERMARK_MASK     0x0000FFFFu

#define BNG_RING_IDX_SHIFT          0u
#define BNG_RING_IDX_MASK           0x0000FFFFu
#define BNG_RING_WRAP               (1u << 16)
#define BNG_RING_PTR_MASK           0x0001FFFFu

/* ============================================================================
 * CANDi (ue build only)
 * ============================================================================ */

#define BNG_CAND_CCE_SHIFT          0u
#define BNG_CAND_CCE_MASK           0x000000FFu
#define BNG_CAND_AL_SHIFT           8u
#define BNG_CAND_AL_MASK            0x00000700u
#define BNG_CAND_SIZES_SHIFT        12u
#define BNG_CAND_SIZES_MASK         0x0000F000u

/* ============================================================================
 * Records: common
 * ============================================================================ */

#define BNG_REC_TYPE_UE_DET         0x01u
#define BNG_REC_TYPE_SCAN_DET       0x02u
#define BNG_REC_TYPE_END            0x03u

#define BNG_REC_W_HEADER            0u
#define BNG_REC_TYPE_SHIFT          0u
#define BNG_REC_TYPE_MASK           0x000000FFu
#define BNG_REC_OCCASION_SHIFT      16u
#define BNG_REC_OCCASION_MASK       0xFFFF0000u

/* ============================================================================
 * Records: detection (ue and scan)
 * ============================================================================ */

#define BNG_DET_W_JOB               1u
#define BNG_DET_CAND_SHIFT          0u
#define BNG_DET_CAND_MASK           0x0000003Fu
#define BNG_DET_SCAN_JOB_SHIFT      0u
#define BNG_DET_SCAN_JOB_MASK       0x0000007Fu
#define BNG_DET_AL_SHIFT            8u
#define BNG_DET_AL_MASK             0x00000700u
#define BNG_DET_CCE_SHIFT           16u
#define BNG_DET_CCE_MASK            0x00FF0000u
#define BNG_DET_CORE_SHIFT          24u
#define BNG_DET_CORE_MASK           0x01000000u
#define BNG_DET_SIZE_IDX_SHIFT      26u
#define BNG_DET_SIZE_IDX_MASK       0x0C000000u

#define BNG_DET_W_SIZE              2u
#define BNG_DET_A_SHIFT             0u
#define BNG_DET_A_MASK              0x000000FFu
#define BNG_DET_RNTI_SLOT_SHIFT     16u
#define BNG_DET_RNTI_SLOT_MASK      0x00030000u

#define BNG_DET_W_RNTI              3u
#define BNG_DET_RNTI_SHIFT          0u
#define BNG_DET_RNTI_MASK           0x0000FFFFu
#define BNG_DET_MARGIN_SHIFT        16u
#define BNG_DET_MARGIN_MASK         0xFFFF0000u

#define BNG_DET_W_MERGED_LO         4u
#define BNG_DET_W_MERGED_HI         5u
#define BNG_DET_MERGED_HI_MASK      0x0000FFFFu

#define BNG_DET_W_PAYLOAD           8u
#define BNG_DET_PAYLOAD_WORDS       5u

/* ============================================================================
 * Records: occasion end
 * ============================================================================ */

#define BNG_END_W_COUNTS            1u
#define BNG_END_DECODES_SHIFT       0u
#define BNG_END_DECODES_MASK        0x000000FFu
#define BNG_END_EARLY_SHIFT         8u
#define BNG_END_EARLY_MASK          0x0000FF00u
#define BNG_END_FLAGS_SHIFT         16u
#define BNG_END_FLAGS_MASK          0x003F0000u

#define BNG_END_CANCELLED           (1u << 0)
#define BNG_END_ABANDONED           (1u << 1)
#define BNG_END_ABORTED             (1u << 2)
#define BNG_END_SHORT_FILL          (1u << 3)
#define BNG_END_SCAN_LIMIT          (1u << 4)
#define BNG_END_REUSED              (1u << 5)

#define BNG_END_W_SKIPPED_LO        2u
#define BNG_END_W_SKIPPED_HI        3u
#define BNG_END_W_INVALID_LO        4u
#define BNG_END_W_INVALID_HI        5u
#define BNG_END_MASK_HI_MASK        0x0000FFFFu

/* Scan build reuses words 2 to 4 for counts and the next position */
#define BNG_END_W_SCAN_SKIPPED      2u
#define BNG_END_W_SCAN_NEXT         3u
#define BNG_END_W_SCAN_INVALID      4u
#define BNG_END_SCAN_NEXT_MASK      0x00001FFFu

/* ============================================================================
 * Field helpers
 * ============================================================================ */

static inline uint32_t bng_get(uint32_t word, uint32_t mask, uint32_t shift)
{
    return (word & mask) >> shift;
}

static inline uint32_t bng_put(uint32_t value, uint32_t mask, uint32_t shift)
{
    return (value << shift) & mask;
}

static inline uint32_t bng_cand(uint32_t first_cce, uint32_t al_log2,
                                uint32_t size_mask)
{
    return bng_put(first_cce, BNG_CAND_CCE_MASK, BNG_CAND_CCE_SHIFT) |
           bng_put(al_log2, BNG_CAND_AL_MASK, BNG_CAND_AL_SHIFT) |
           bng_put(size_mask, BNG_CAND_SIZES_MASK, BNG_CAND_SIZES_SHIFT);
}

static inline uint32_t bng_rnti(uint32_t value, int valid)
{
    return (value & BNG_RNTI_VALUE_MASK) | (valid ? BNG_RNTI_VALID : 0u);
}

static inline uint32_t bng_go(uint32_t buffer, int reuse)
{
    return (buffer & BNG_GO_BUFFER_MASK) | (reuse ? BNG_GO_REUSE : 0u);
}

static inline uint32_t bng_scan_pos(uint32_t al_log2, uint32_t cce,
                                    uint32_t size_idx)
{
    return bng_put(al_log2, BNG_SCAN_POS_AL_MASK, BNG_SCAN_POS_AL_SHIFT) |
           bng_put(cce, BNG_SCAN_POS_CCE_MASK, BNG_SCAN_POS_CCE_SHIFT) |
           bng_put(size_idx, BNG_SCAN_POS_SIZE_MASK, BNG_SCAN_POS_SIZE_SHIFT);
}

static inline uint32_t bng_ring_addr(uint32_t ring_base, uint32_t index)
{
    return (ring_base & BNG_RING_BASE_MASK) + BNG_RECORD_BYTES * index;
}

/* ============================================================================
 * Ring helpers
 * ============================================================================ */

/* Pointers carry the index in bits 15:0 and a wrap bit that toggles at RING_SIZE */
static inline uint32_t bng_ring_unread(uint32_t wr, uint32_t rd,
                                       uint32_t ring_size)
{
    uint32_t wr_idx = wr & BNG_RING_IDX_MASK;
    uint32_t rd_idx = rd & BNG_RING_IDX_MASK;

    if ((wr ^ rd) & BNG_RING_WRAP)
        return wr_idx + ring_size - rd_idx;
    return wr_idx - rd_idx;
}

static inline int bng_ring_full(uint32_t wr, uint32_t rd, uint32_t ring_size)
{
    return bng_ring_unread(wr, rd, ring_size) == ring_size;
}

static inline uint32_t bng_ring_next(uint32_t ptr, uint32_t ring_size)
{
    uint32_t index = (ptr & BNG_RING_IDX_MASK) + 1u;
    uint32_t wrap = ptr & BNG_RING_WRAP;

    if (index >= ring_size) {
        index = 0u;
        wrap ^= BNG_RING_WRAP;
    }
    return wrap | index;
}

/* ============================================================================
 * Record helpers
 * ============================================================================ */

static inline uint32_t bng_rec_type(const uint32_t *record)
{
    return bng_get(record[BNG_REC_W_HEADER], BNG_REC_TYPE_MASK,
                   BNG_REC_TYPE_SHIFT);
}

static inline uint32_t bng_rec_occasion(const uint32_t *record)
{
    return bng_get(record[BNG_REC_W_HEADER], BNG_REC_OCCASION_MASK,
                   BNG_REC_OCCASION_SHIFT);
}

static inline int16_t bng_det_margin(const uint32_t *record)
{
    return (int16_t)(uint16_t)bng_get(record[BNG_DET_W_RNTI],
                                      BNG_DET_MARGIN_MASK,
                                      BNG_DET_MARGIN_SHIFT);
}

static inline uint64_t bng_det_merged(const uint32_t *record)
{
    return (uint64_t)record[BNG_DET_W_MERGED_LO] |
           ((uint64_t)(record[BNG_DET_W_MERGED_HI] & BNG_DET_MERGED_HI_MASK)
            << 32);
}

/* Payload bit a_i is in word 8 + i / 32, bit i % 32 */
static inline uint32_t bng_det_payload_bit(const uint32_t *record, uint32_t i)
{
    return (record[BNG_DET_W_PAYLOAD + i / 32u] >> (i % 32u)) & 1u;
}

static inline uint64_t bng_end_skipped(const uint32_t *record)
{
    return (uint64_t)record[BNG_END_W_SKIPPED_LO] |
           ((uint64_t)(record[BNG_END_W_SKIPPED_HI] & BNG_END_MASK_HI_MASK)
            << 32);
}

static inline uint64_t bng_end_invalid(const uint32_t *record)
{
    return (uint64_t)record[BNG_END_W_INVALID_LO] |
           ((uint64_t)(record[BNG_END_W_INVALID_HI] & BNG_END_MASK_HI_MASK)
            << 32);
}

#endif /* BNG_REGS_H */
