/* Tychy-FPS register and record definitions */

#ifndef TY_FPS_REGS_H
#define TY_FPS_REGS_H

#include <stdint.h>

/* Register offsets */
#define TY_FPS_ID                  0x000u
#define TY_FPS_CTRL                0x004u
#define TY_FPS_STATUS              0x008u
#define TY_FPS_IRQ_STATUS          0x00Cu
#define TY_FPS_IRQ_ENABLE          0x010u
#define TY_FPS_MODE                0x020u
#define TY_FPS_COUNT               0x024u
#define TY_FPS_START_INDEX         0x028u
#define TY_FPS_SAMPLES             0x02Cu
#define TY_FPS_IN_ADDR_LO          0x030u
#define TY_FPS_IN_ADDR_HI          0x034u
#define TY_FPS_VOX_ADDR_LO         0x038u
#define TY_FPS_VOX_ADDR_HI         0x03Cu
#define TY_FPS_SMP_ADDR_LO         0x040u
#define TY_FPS_SMP_ADDR_HI         0x044u
#define TY_FPS_RES_VOXELS          0x050u
#define TY_FPS_RES_SAMPLES         0x054u
#define TY_FPS_RES_FLAGS           0x058u

/* Counters of the last job, 32 bits, holding at 0xFFFFFFFF */
#define TY_FPS_CNT_CLEAR_WAIT      0x080u
#define TY_FPS_CNT_READ            0x084u
#define TY_FPS_CNT_FINISH          0x088u
#define TY_FPS_CNT_SAMPLE          0x08Cu
#define TY_FPS_CNT_FLUSH           0x090u
#define TY_FPS_CNT_POINTS          0x094u
#define TY_FPS_CNT_VOX_STALL       0x098u
#define TY_FPS_CNT_ACC_STALL       0x09Cu
#define TY_FPS_CNT_RD_BEATS        0x0A0u
#define TY_FPS_CNT_WR_BEATS        0x0A4u
#define TY_FPS_CNT_DRAIN           0x0A8u
#define TY_FPS_COUNTERS            11u

#define TY_FPS_ID_VALUE            0x46500100u

/* CTRL; both bits read as 0 */
#define TY_FPS_CTRL_START          (1u << 0)
#define TY_FPS_CTRL_ABORT          (1u << 1)

/* STATUS */
#define TY_FPS_STATUS_BUSY         (1u << 0)
#define TY_FPS_STATUS_CLEARING     (1u << 1)
#define TY_FPS_STATUS_ABORTED      (1u << 2)
#define TY_FPS_STATUS_PHASE_SHIFT  4
#define TY_FPS_STATUS_PHASE_MASK   (0x7u << TY_FPS_STATUS_PHASE_SHIFT)
#define TY_FPS_STATUS_ERROR_SHIFT  8
#define TY_FPS_STATUS_ERROR_MASK   (0xFu << TY_FPS_STATUS_ERROR_SHIFT)
#define TY_FPS_STATUS_PHASE(s)     (((s) & TY_FPS_STATUS_PHASE_MASK) >> TY_FPS_STATUS_PHASE_SHIFT)
#define TY_FPS_STATUS_ERROR(s)     (((s) & TY_FPS_STATUS_ERROR_MASK) >> TY_FPS_STATUS_ERROR_SHIFT)

/* Phases in STATUS.PHASE */
#define TY_FPS_PHASE_IDLE          0u
#define TY_FPS_PHASE_CLEAR         1u
#define TY_FPS_PHASE_READ          2u
#define TY_FPS_PHASE_FINISH        3u
#define TY_FPS_PHASE_SAMPLE        4u
#define TY_FPS_PHASE_FLUSH         5u
#define TY_FPS_PHASE_DRAIN         6u

/* Error codes in STATUS.ERROR */
#define TY_FPS_ERR_NONE            0u
#define TY_FPS_ERR_BAD_JOB         1u
#define TY_FPS_ERR_VOXEL_FULL      2u
#define TY_FPS_ERR_READ            3u
#define TY_FPS_ERR_WRITE           4u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define TY_FPS_IRQ_DONE            (1u << 0)
#define TY_FPS_IRQ_ERROR           (1u << 1)

/* MODE fields */
#define TY_FPS_MODE_VOXEL          0u
#define TY_FPS_MODE_SAMPLE         1u
#define TY_FPS_MODE_VOXEL_SAMPLE   2u
#define TY_FPS_MODE_MODE_MASK      0x3u
#define TY_FPS_MODE_MEAN           (1u << 4)
#define TY_FPS_MODE_EDGE_SHIFT     8
#define TY_FPS_MODE_EDGE_MASK      (0xFu << TY_FPS_MODE_EDGE_SHIFT)
#define TY_FPS_MODE_STRIDE_SHIFT   16
#define TY_FPS_MODE_STRIDE_MASK    (0xFFu << TY_FPS_MODE_STRIDE_SHIFT)
#define TY_FPS_MODE_WORD(mode, mean, edge, stride) \
  (((mode) & TY_FPS_MODE_MODE_MASK) | ((mean) ? TY_FPS_MODE_MEAN : 0u) | \
   (((uint32_t)(edge) << TY_FPS_MODE_EDGE_SHIFT) & TY_FPS_MODE_EDGE_MASK) | \
   (((uint32_t)(stride) << TY_FPS_MODE_STRIDE_SHIFT) & TY_FPS_MODE_STRIDE_MASK))

/* RES_FLAGS */
#define TY_FPS_FLAG_SHORT          (1u << 0)

/* Job limits */
#define TY_FPS_MAX_POINTS          1048575u
#define TY_FPS_MAX_SAMPLE_POINTS   16384u
#define TY_FPS_MAX_VOXELS          16384u
#define TY_FPS_EDGE_MAX            15u
#define TY_FPS_ADDR_ALIGN          16u
#define TY_FPS_ADDR_HI_MASK        0xFFu
#define TY_FPS_RECORD_BYTES        16u

/* First sample record's distance, which no distance selected */
#define TY_FPS_DIST_NONE           0xFFFFFFFFu

/* Records: 16 bytes, little-endian */
typedef struct {
  int16_t x;
  int16_t y;
  int16_t z;
  uint16_t zero;
  uint32_t count;
  uint32_t first_index;
} ty_fps_vox_record_t;

typedef struct {
  int16_t x;
  int16_t y;
  int16_t z;
  uint16_t zero;
  uint32_t index;
  uint32_t distance;
} ty_fps_smp_record_t;

#endif
