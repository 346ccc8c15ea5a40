/* Marmande-UWB register map */

#ifndef MRM_REGS_H
#define MRM_REGS_H

#include <stdint.h>

/* Register offsets in bytes */
#define MRM_ID             0x000u
#define MRM_CONFIG         0x004u
#define MRM_CTRL           0x008u
#define MRM_STATUS         0x00Cu
#define MRM_IRQ_STATUS     0x010u
#define MRM_IRQ_ENABLE     0x014u
#define MRM_DMA_ERR_INFO   0x018u
#define MRM_CNT_FRAMES     0x020u
#define MRM_CNT_IGNORED    0x024u
#define MRM_CNT_IN_JOB     0x028u
#define MRM_CNT_MISSED     0x02Cu
#define MRM_CNT_RECORDS    0x030u
#define MRM_CNT_SAT        0x034u
#define MRM_DESC_PUSH      0x040u
#define MRM_QUEUE          0x044u
#define MRM_DESC(n)        (0x080u + 4u * (n))
#define MRM_RING_BASE_LO   0x100u
#define MRM_RING_BASE_HI   0x104u
#define MRM_RING_SIZE      0x108u
#define MRM_RING_WR        0x10Cu
#define MRM_RING_RD        0x110u
#define MRM_MF_TAP(k)      (0x200u + 4u * (k))
#define MRM_MF_COMMIT      0x240u
#define MRM_FP_TPL0(k)     (0x280u + 4u * (k))
#define MRM_FP_TPL1(k)     (0x2A0u + 4u * (k))
#define MRM_FP_COMMIT      0x2C0u
#define MRM_KEY_STAGE(n)   (0x300u + 4u * (n))
#define MRM_KEY_CMD        0x310u
#define MRM_KEY_STATUS     0x314u

#define MRM_ID_VALUE       0x4D524D01u
#define MRM_DESC_WORDS     32u
#define MRM_QUEUE_DEPTH    4u
#define MRM_MF_TAPS        16u
#define MRM_FIT_TAPS       8u
#define MRM_KEY_SLOTS      8u

/* CONFIG */
#define MRM_CONFIG_VERIFY          (1u << 0)
#define MRM_CONFIG_LANES(v)        (((v) >> 8) & 0xFFu)
#define MRM_CONFIG_WMAX(v)         (((v) >> 16) & 0xFFFFu)

/* CTRL */
#define MRM_CTRL_ABORT             (1u << 0)

/* STATUS */
#define MRM_STATUS_QUEUED(v)       ((v) & 0x7u)
#define MRM_STATUS_ARMED           (1u << 3)
#define MRM_STATUS_RUNNING         (1u << 4)
#define MRM_STATUS_DMA_BUSY        (1u << 5)
#define MRM_STATUS_KEY_BUSY        (1u << 6)
#define MRM_STATUS_MF_PENDING      (1u << 7)
#define MRM_STATUS_FP_PENDING      (1u << 8)

/* IRQ_STATUS and IRQ_ENABLE; IRQ_STATUS is write-one-to-clear */
#define MRM_IRQ_REC_WRITTEN        (1u << 0)
#define MRM_IRQ_VERDICT            (1u << 1)
#define MRM_IRQ_DMA_ERR            (1u << 2)
#define MRM_IRQ_MISSED             (1u << 3)
#define MRM_IRQ_BLOCK_DONE         (1u << 4)
#define MRM_IRQ_ALL                0x1Fu

/* DMA_ERR_INFO, cleared with IRQ_STATUS.DMA_ERR */
#define MRM_DMA_ERR_SEQ(v)         ((v) & 0xFFFFu)
#define MRM_DMA_ERR_VALID          (1u << 16)
#define MRM_DMA_ERR_KIND(v)        (((v) >> 17) & 0x3u)
#define MRM_DMA_ERR_KIND_RECORD    0u
#define MRM_DMA_ERR_KIND_SNAPSHOT  1u
#define MRM_DMA_ERR_KIND_METRICS   2u

/* QUEUE */
#define MRM_QUEUE_COUNT(v)         ((v) & 0x7u)
#define MRM_QUEUE_NEXT_SEQ(v)      (((v) >> 16) & 0xFFFFu)

/* RING_BASE_LO keeps bits 31:6; RING_SIZE is at least 2 */
#define MRM_RING_BASE_ALIGN        64u
#define MRM_RING_SIZE_MIN          2u

/* MF_COMMIT and FP_COMMIT */
#define MRM_COMMIT_GO              (1u << 0)
#define MRM_COMMIT_ACTIVE_GEN(v)   ((v) & 0xFu)
#define MRM_COMMIT_COMMITTED_GEN(v) (((v) >> 4) & 0xFu)
#define MRM_COMMIT_PENDING         (1u << 8)
#define MRM_COMMIT_BUILDING        (1u << 9)

/* KEY_CMD, one action bit per write */
#define MRM_KEY_CMD_SLOT(s)        ((uint32_t)(s) & 0x7u)
#define MRM_KEY_CMD_COMMIT         (1u << 8)
#define MRM_KEY_CMD_ZEROIZE        (1u << 9)
#define MRM_KEY_CMD_ZEROIZE_ALL    (1u << 10)

/* KEY_STATUS */
#define MRM_KEY_STATUS_LOADED(v)    ((v) & 0xFFu)
#define MRM_KEY_STATUS_EXHAUSTED(v) (((v) >> 8) & 0xFFu)
#define MRM_KEY_STATUS_BUSY         (1u << 16)

/* Descriptor fields: word, shift and width */
#define MRM_D_FIELD(word, shift, width) \
  (((uint32_t)(word) << 16) | ((uint32_t)(shift) << 8) | (uint32_t)(width))
#define MRM_D_WORD(f)     ((f) >> 16)
#define MRM_D_SHIFT(f)    (((f) >> 8) & 0xFFu)
#define MRM_D_WIDTH(f)    ((f) & 0xFFu)

#define MRM_D_SPACING     MRM_D_FIELD(0, 0, 2)
#define MRM_D_NSEG        MRM_D_FIELD(0, 2, 2)
#define MRM_D_SLOT        MRM_D_FIELD(0, 4, 3)
#define MRM_D_PLACE       MRM_D_FIELD(0, 7, 1)
#define MRM_D_SNAP_EN     MRM_D_FIELD(0, 8, 1)
#define MRM_D_MET_EN      MRM_D_FIELD(0, 9, 1)
#define MRM_D_DC_EN       MRM_D_FIELD(0, 10, 1)
#define MRM_D_EARLY_EN    MRM_D_FIELD(0, 11, 1)
#define MRM_D_DC_LOG2     MRM_D_FIELD(0, 12, 4)
#define MRM_D_MF_SHIFT    MRM_D_FIELD(0, 16, 4)
#define MRM_D_FP_SHIFT    MRM_D_FIELD(0, 20, 4)
#define MRM_D_NF_LOG2     MRM_D_FIELD(0, 24, 4)
#define MRM_D_WINDOW      MRM_D_FIELD(1, 0, 11)
#define MRM_D_STS_OFFSET  MRM_D_FIELD(1, 16, 16)
#define MRM_D_SEG_LEN0    MRM_D_FIELD(2, 0, 13)
#define MRM_D_SEG_LEN1    MRM_D_FIELD(2, 16, 13)
#define MRM_D_SEG_LEN2    MRM_D_FIELD(3, 0, 13)
#define MRM_D_SEG_LEN3    MRM_D_FIELD(3, 16, 13)
#define MRM_D_GAP0        MRM_D_FIELD(4, 0, 16)
#define MRM_D_GAP1        MRM_D_FIELD(4, 16, 16)
#define MRM_D_GAP2        MRM_D_FIELD(5, 0, 16)
#define MRM_D_TAG         MRM_D_FIELD(5, 16, 16)
#define MRM_D_DRIFT       MRM_D_FIELD(6, 0, 32)
#define MRM_D_NCO_INC     MRM_D_FIELD(7, 0, 32)
#define MRM_D_NCO_PHASE0  MRM_D_FIELD(8, 0, 32)
#define MRM_D_SEED0       MRM_D_FIELD(9, 0, 32)
#define MRM_D_SEED1       MRM_D_FIELD(10, 0, 32)
#define MRM_D_SEED2       MRM_D_FIELD(11, 0, 32)
#define MRM_D_SEED3       MRM_D_FIELD(12, 0, 32)
#define MRM_D_EARLIEST_LO MRM_D_FIELD(13, 0, 32)
#define MRM_D_EARLIEST_HI MRM_D_FIELD(14, 0, 16)
#define MRM_D_NARROW_MIN  MRM_D_FIELD(14, 16, 12)
#define MRM_D_NARROW_FRAC MRM_D_FIELD(14, 28, 4)
#define MRM_D_THR_FACTOR  MRM_D_FIELD(15, 0, 8)
#define MRM_D_SB_SPAN     MRM_D_FIELD(15, 8, 10)
#define MRM_D_PK_LOG2     MRM_D_FIELD(15, 18, 4)
#define MRM_D_THR_MIN     MRM_D_FIELD(16, 0, 32)
#define MRM_D_PLACE_LAG   MRM_D_FIELD(17, 0, 11)
#define MRM_D_PRE_OFFSET  MRM_D_FIELD(17, 16, 6)
#define MRM_D_EARLY_SPAN  MRM_D_FIELD(17, 24, 6)
#define MRM_D_OVR_THR     MRM_D_FIELD(18, 0, 16)
#define MRM_D_OVR_MAX     MRM_D_FIELD(18, 16, 16)
#define MRM_D_COH_THR     MRM_D_FIELD(19, 0, 8)
#define MRM_D_PHA_TOL     MRM_D_FIELD(19, 8, 2)
#define MRM_D_PHA_MIN     MRM_D_FIELD(19, 16, 7)
#define MRM_D_E_FLOOR     MRM_D_FIELD(20, 0, 32)
#define MRM_D_DISP_HI     MRM_D_FIELD(21, 0, 8)
#define MRM_D_DISP_LO     MRM_D_FIELD(21, 8, 8)
#define MRM_D_DISP_MAX    MRM_D_FIELD(21, 16, 7)
#define MRM_D_EARLY_THR   MRM_D_FIELD(21, 24, 8)
#define MRM_D_SNAP_ADDR_LO MRM_D_FIELD(22, 0, 32)
#define MRM_D_SNAP_ADDR_HI MRM_D_FIELD(23, 0, 32)
#define MRM_D_MET_ADDR_LO MRM_D_FIELD(24, 0, 32)
#define MRM_D_MET_ADDR_HI MRM_D_FIELD(25, 0, 32)
#define MRM_D_E_NOISE     MRM_D_FIELD(26, 0, 32)
#define MRM_D_EXPL_0      MRM_D_FIELD(27, 0, 16)
#define MRM_D_EXPL_1      MRM_D_FIELD(27, 16, 16)
#define MRM_D_EXPL_2      MRM_D_FIELD(28, 0, 16)
#define MRM_D_EXPL_3      MRM_D_FIELD(28, 16, 16)
#define MRM_D_EXPL_4      MRM_D_FIELD(29, 0, 16)
#define MRM_D_EXPL_PRE    MRM_D_FIELD(29, 16, 16)
#define MRM_D_SPAN_EN     MRM_D_FIELD(30, 0, 1)
#define MRM_D_CHK_SPAN    MRM_D_FIELD(30, 1, 3)
#define MRM_D_ALIAS_DEPTH MRM_D_FIELD(30, 4, 4)
#define MRM_D_PRE_SPAN    MRM_D_FIELD(30, 8, 4)
#define MRM_D_PRE_SCALE   MRM_D_FIELD(30, 12, 4)
#define MRM_D_UEX_REL     MRM_D_FIELD(30, 16, 8)
#define MRM_D_UEX_GAIN    MRM_D_FIELD(30, 24, 8)
#define MRM_D_UEX_THR     MRM_D_FIELD(31, 0, 16)
#define MRM_D_COH_MIN     MRM_D_FIELD(31, 16, 12)
#define MRM_D_SLF_FRAC    MRM_D_FIELD(31, 28, 4)

#define MRM_SPACING_4     0u
#define MRM_SPACING_8     1u
#define MRM_SPACING_16    2u

/* Set one field in a staged descriptor */
static inline void mrm_desc_set(uint32_t desc[MRM_DESC_WORDS], uint32_t field, uint32_t value)
{
  uint32_t width = MRM_D_WIDTH(field);
  uint32_t mask = (width == 32u) ? 0xFFFFFFFFu : ((1u << width) - 1u);
  uint32_t shift = MRM_D_SHIFT(field);
  uint32_t *word = &desc[MRM_D_WORD(field)];
  *word = (*word & ~(mask << shift)) | ((value & mask) << shift);
}

/* Record status codes */
#define MRM_ST_OK          0u
#define MRM_ST_INVALID     1u
#define MRM_ST_KEY         2u
#define MRM_ST_ZEROIZED    3u
#define MRM_ST_SAMPLE_GAP  4u
#define MRM_ST_OVERRUN     5u
#define MRM_ST_NO_PATH     6u
#define MRM_ST_ABORTED     7u

/* Reject reason bits */
#define MRM_RSN_COHERENCE   (1u << 0)
#define MRM_RSN_PHASE       (1u << 1)
#define MRM_RSN_DISPERSION  (1u << 2)
#define MRM_RSN_EARLY       (1u << 3)
#define MRM_RSN_OVER_ENERGY (1u << 4)
#define MRM_RSN_OUTSIDE     (1u << 5)
#define MRM_RSN_NO_PATH     (1u << 6)
#define MRM_RSN_SPAN        (1u << 7)
#define MRM_RSN_PRE         (1u << 8)
#define MRM_RSN_WEAK        (1u << 9)

/* Record, eight little-endian 64-bit beats in a 64-byte ring slot */
#define MRM_RECORD_BYTES   64u

struct mrm_record {
  uint64_t beat[8];
};

#define MRM_REC_SEQ(r)       ((uint16_t)((r)->beat[0]))
#define MRM_REC_STATUS(r)    ((uint8_t)((r)->beat[0] >> 16))
#define MRM_REC_PASS(r)      ((unsigned)(((r)->beat[0] >> 24) & 1u))
#define MRM_REC_REASON(r)    ((unsigned)(((r)->beat[0] >> 32) & 0x3FFu))
#define MRM_REC_TAG(r)       ((uint16_t)((r)->beat[0] >> 48))
#define MRM_REC_FRAME_TS(r)  ((r)->beat[1] & 0xFFFFFFFFFFFFull)
#define MRM_REC_STROBES(r)   ((uint16_t)((r)->beat[1] >> 48))
#define MRM_REC_TS_Q6(r)     ((r)->beat[2])
#define MRM_REC_FP_Q6(r)     ((int32_t)(uint32_t)((r)->beat[3]))
#define MRM_REC_RESID_Q6(r)  ((int16_t)(uint16_t)((r)->beat[3] >> 32))
#define MRM_REC_PEAK_LAG(r)  ((uint16_t)((r)->beat[3] >> 48))
#define MRM_REC_FLOOR(r)     ((uint32_t)((r)->beat[4]))
#define MRM_REC_THRESHOLD(r) ((uint32_t)((r)->beat[4] >> 32))
#define MRM_REC_E_FP(r)      ((uint32_t)((r)->beat[5]))
#define MRM_REC_EARLY(r)     ((uint32_t)((r)->beat[5] >> 32))
#define MRM_REC_N(r)         ((uint16_t)((r)->beat[6]))
#define MRM_REC_AGREE(r)     ((unsigned)(((r)->beat[6] >> 16) & 0x7Fu))
#define MRM_REC_DISP_CNT(r)  ((unsigned)(((r)->beat[6] >> 24) & 0x7Fu))
#define MRM_REC_OVR_CNT(r)   ((uint16_t)((r)->beat[6] >> 32))
#define MRM_REC_SAT_CNT(r)   ((uint16_t)((r)->beat[6] >> 48))
#define MRM_REC_T_I(r)       ((int32_t)(uint32_t)((r)->beat[7]))
#define MRM_REC_T_Q(r)       ((int32_t)(uint32_t)((r)->beat[7] >> 32))

/* Snapshot and metrics trailer beat */
#define MRM_TRAILER_SEQ(t)   ((uint16_t)(t))
#define MRM_TRAILER_ERROR(t) ((unsigned)(((t) >> 16) & 1u))
#define MRM_TRAILER_MARK(t)  ((unsigned)(((t) >> 24) & 0xFFu))
#define MRM_TRAILER_BEATS(t) ((uint32_t)((t) >> 32))
#define MRM_TRAILER_MARK_VALUE 0xA5u

#endif
