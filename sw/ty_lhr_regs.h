/* Tychy-LHR register and record definitions */

#ifndef TY_LHR_REGS_H
#define TY_LHR_REGS_H

#include <stdint.h>

/* Register offsets */
#define TY_LHR_ID                  0x000u
#define TY_LHR_CTRL                0x004u
#define TY_LHR_STATUS              0x008u
#define TY_LHR_IRQ_STATUS          0x00Cu
#define TY_LHR_IRQ_ENABLE          0x010u
#define TY_LHR_ERR_INDEX           0x014u
#define TY_LHR_CHAN_ENABLE         0x020u
#define TY_LHR_GATE_START          0x024u
#define TY_LHR_BIN_SHIFT           0x028u
#define TY_LHR_NUM_RETURNS         0x02Cu
#define TY_LHR_WEIGHT_LO           0x030u
#define TY_LHR_WEIGHT_HI           0x034u
#define TY_LHR_THR_K               0x038u
#define TY_LHR_THR_FLOOR           0x03Cu
#define TY_LHR_RANGE_SCALE         0x040u
#define TY_LHR_OUT_SHIFT           0x044u
#define TY_LHR_RING_BASE_LO        0x050u
#define TY_LHR_RING_BASE_HI        0x054u
#define TY_LHR_RING_SIZE           0x058u
#define TY_LHR_RING_WR             0x05Cu
#define TY_LHR_RING_RD             0x060u

/* Counters, 32 bits, wrapping */
#define TY_LHR_EVT_TAKEN           0x080u
#define TY_LHR_EVT_GATED           0x084u
#define TY_LHR_EVT_LOST            0x088u
#define TY_LHR_SHOTS               0x08Cu
#define TY_LHR_COLUMNS             0x090u
#define TY_LHR_DROPPED             0x094u
#define TY_LHR_POINTS              0x098u
#define TY_LHR_SAT_CHANNELS        0x09Cu
#define TY_LHR_RING_WAIT           0x0A0u

/* Channel table, four registers a channel */
#define TY_LHR_CHANNELS            16u
#define TY_LHR_RANGE_OFFSET(c)     (0x100u + 16u * (c))
#define TY_LHR_AZ_OFFSET(c)        (0x104u + 16u * (c))
#define TY_LHR_COS_EL(c)           (0x108u + 16u * (c))
#define TY_LHR_SIN_EL(c)           (0x10Cu + 16u * (c))

#define TY_LHR_ID_VALUE            0x4C480100u

/* CTRL; CNT_CLEAR reads as 0 */
#define TY_LHR_CTRL_ENABLE         (1u << 0)
#define TY_LHR_CTRL_CNT_CLEAR      (1u << 1)

/* STATUS */
#define TY_LHR_STATUS_BUSY         (1u << 0)
#define TY_LHR_STATUS_CLEARING     (1u << 1)
#define TY_LHR_STATUS_HALTED       (1u << 2)
#define TY_LHR_STATUS_ERR_RESP_SHIFT 4
#define TY_LHR_STATUS_ERR_RESP_MASK  (0x3u << TY_LHR_STATUS_ERR_RESP_SHIFT)

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define TY_LHR_IRQ_COL_DONE        (1u << 0)
#define TY_LHR_IRQ_COL_DROP        (1u << 1)
#define TY_LHR_IRQ_ERROR           (1u << 2)

/* Configuration fields */
#define TY_LHR_CHAN_ENABLE_MASK    0xFFFFu
#define TY_LHR_GATE_START_MASK     0x3FFFu
#define TY_LHR_BIN_SHIFT_MASK      0x3u
#define TY_LHR_NUM_RETURNS_MASK    0x7u
#define TY_LHR_NUM_RETURNS_MIN     1u
#define TY_LHR_NUM_RETURNS_MAX     4u
#define TY_LHR_TAPS                7u
#define TY_LHR_WEIGHT_SHIFT(i)     (8u * ((i) & 3u))
#define TY_LHR_WEIGHT_REG(i)       ((i) < 4u ? TY_LHR_WEIGHT_LO : TY_LHR_WEIGHT_HI)
#define TY_LHR_THR_K_MASK          0xFFu
#define TY_LHR_THR_FLOOR_MASK      0xFFFFu
#define TY_LHR_RANGE_SCALE_MASK    0xFFFFFFu
#define TY_LHR_OUT_SHIFT_MASK      0x7u
#define TY_LHR_AZ_OFFSET_MASK      0xFFFu
#define TY_LHR_TRIG_MASK           0xFFFFu

/* Ring: 4 KiB aligned, 2^n slots of 16 bytes, n from 8 to 20 */
#define TY_LHR_RING_BASE_LO_MASK   0xFFFFF000u
#define TY_LHR_RING_BASE_HI_MASK   0x000000FFu
#define TY_LHR_RING_SIZE_MASK      0x1Fu
#define TY_LHR_RING_SIZE_MIN       8u
#define TY_LHR_RING_SIZE_MAX       20u
#define TY_LHR_RING_ALIGN          4096u
#define TY_LHR_RECORD_BYTES        16u

/* Bus responses in ERR_RESP */
#define TY_LHR_RESP_SLVERR         2u
#define TY_LHR_RESP_DECERR         3u

/* Event beats */
#define TY_LHR_EVT_EVENTS          0u
#define TY_LHR_EVT_SHOT            1u
#define TY_LHR_EVT_COLUMN          2u
#define TY_LHR_SLOT_BITS           17u
#define TY_LHR_SLOT_VALID          (1u << 16)
#define TY_LHR_SLOT_CHANNEL_SHIFT  14
#define TY_LHR_SLOT_CHANNEL_MASK   (0x3u << TY_LHR_SLOT_CHANNEL_SHIFT)
#define TY_LHR_SLOT_CODE_MASK      0x3FFFu

/* A record is two little-endian 64-bit words; the type sits in bits 63:62 of word 1 */
#define TY_LHR_FIELD(w, shift, bits) ((uint32_t)(((w) >> (shift)) & ((1ull << (bits)) - 1u)))
#define TY_LHR_SIGNED16(v)         ((int16_t)(uint16_t)(v))

#define TY_LHR_REC_TYPE(w1)        TY_LHR_FIELD(w1, 62, 2)
#define TY_LHR_REC_POINT           0u
#define TY_LHR_REC_COLUMN          1u

/* Point record, word 0 */
#define TY_LHR_PT_X(w0)            TY_LHR_SIGNED16(TY_LHR_FIELD(w0, 0, 16))
#define TY_LHR_PT_Y(w0)            TY_LHR_SIGNED16(TY_LHR_FIELD(w0, 16, 16))
#define TY_LHR_PT_Z(w0)            TY_LHR_SIGNED16(TY_LHR_FIELD(w0, 32, 16))
#define TY_LHR_PT_INTENSITY(w0)    TY_LHR_FIELD(w0, 48, 16)

/* Point record, word 1 */
#define TY_LHR_PT_RANGE(w1)        TY_LHR_FIELD(w1, 0, 18)
#define TY_LHR_PT_CHANNEL(w1)      TY_LHR_FIELD(w1, 18, 4)
#define TY_LHR_PT_RANK(w1)         TY_LHR_FIELD(w1, 22, 2)
#define TY_LHR_PT_AMBIENT(w1)      TY_LHR_FIELD(w1, 24, 16)
#define TY_LHR_PT_BIN(w1)          TY_LHR_FIELD(w1, 40, 10)
#define TY_LHR_PT_SUBBIN(w1)       TY_LHR_FIELD(w1, 50, 7)
#define TY_LHR_PT_SATURATED(w1)    TY_LHR_FIELD(w1, 57, 1)
#define TY_LHR_PT_RANGE_CLIP(w1)   TY_LHR_FIELD(w1, 58, 1)
#define TY_LHR_PT_COORD_CLIP(w1)   TY_LHR_FIELD(w1, 59, 1)

/* Column record, word 0 */
#define TY_LHR_COL_NUMBER(w0)      TY_LHR_FIELD(w0, 0, 16)
#define TY_LHR_COL_AZIMUTH(w0)     TY_LHR_FIELD(w0, 16, 12)
#define TY_LHR_COL_SHOTS(w0)       TY_LHR_FIELD(w0, 32, 16)
#define TY_LHR_COL_POINTS(w0)      TY_LHR_FIELD(w0, 48, 16)

/* Column record, word 1 */
#define TY_LHR_COL_SAT_MASK(w1)    TY_LHR_FIELD(w1, 0, 16)
#define TY_LHR_COL_DROPPED(w1)     TY_LHR_FIELD(w1, 16, 16)

typedef struct {
  uint64_t word[2];
} ty_lhr_record_t;

#endif
