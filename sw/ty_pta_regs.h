/* Tychy-PTA register and descriptor definitions */

#ifndef TY_PTA_REGS_H
#define TY_PTA_REGS_H

#include <stdint.h>

/* Register offsets */
#define TY_PTA_ID                  0x000u
#define TY_PTA_CONFIG              0x004u
#define TY_PTA_CTRL                0x008u
#define TY_PTA_STATUS              0x00Cu
#define TY_PTA_IRQ_STATUS          0x010u
#define TY_PTA_IRQ_ENABLE          0x014u
#define TY_PTA_RING_BASE_LO        0x018u
#define TY_PTA_RING_BASE_HI        0x01Cu
#define TY_PTA_RING_SIZE           0x020u
#define TY_PTA_RING_TAIL           0x024u
#define TY_PTA_RING_RELEASE        0x028u
#define TY_PTA_RING_HEAD           0x02Cu
#define TY_PTA_ERR_INFO            0x030u
#define TY_PTA_ERR_HEAD            0x034u
#define TY_PTA_PERF_BUSY           0x040u
#define TY_PTA_PERF_QUERIES        0x044u
#define TY_PTA_PERF_PAGE_FETCH     0x048u
#define TY_PTA_PERF_COORD_FETCH    0x04Cu
#define TY_PTA_PERF_MAC_BUSY       0x050u
#define TY_PTA_PERF_CAPPED         0x054u
#define TY_PTA_TABLE_OCCUPANCY     0x058u
#define TY_PTA_STASH_HIGH          0x05Cu
#define TY_PTA_PERF_INSERT_STALL   0x060u

#define TY_PTA_ID_VALUE            0x54590100u

/* CONFIG */
#define TY_PTA_CONFIG_BIAS_EN      (1u << 0)
#define TY_PTA_CONFIG_RADIUS_EN    (1u << 1)

/* CTRL; ABORT, RESUME and PERF_CLEAR are one-cycle commands and read as 0 */
#define TY_PTA_CTRL_ENABLE         (1u << 0)
#define TY_PTA_CTRL_ABORT          (1u << 1)
#define TY_PTA_CTRL_RESUME         (1u << 2)
#define TY_PTA_CTRL_PERF_CLEAR     (1u << 3)

/* STATUS */
#define TY_PTA_STATUS_BUSY         (1u << 0)
#define TY_PTA_STATUS_HALTED       (1u << 1)
#define TY_PTA_STATUS_TABLE_VALID  (1u << 2)
#define TY_PTA_STATUS_ERR_SHIFT    8
#define TY_PTA_STATUS_ERR_MASK     (0xFFu << TY_PTA_STATUS_ERR_SHIFT)

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define TY_PTA_IRQ_DONE            (1u << 0)
#define TY_PTA_IRQ_ERROR           (1u << 1)

/* Ring geometry */
#define TY_PTA_RING_BASE_LO_MASK   0xFFFFFF80u
#define TY_PTA_RING_BASE_HI_MASK   0x000000FFu
#define TY_PTA_RING_SIZE_MASK      0x0000000Fu

/* ERR_INFO */
#define TY_PTA_ERR_INFO_CODE_MASK      0xFFu
#define TY_PTA_ERR_INFO_STATUS_FAILED  (1u << 8)

/* Error codes */
#define TY_PTA_ERR_OK              0u
#define TY_PTA_ERR_DESC            1u
#define TY_PTA_ERR_NO_TABLE        2u
#define TY_PTA_ERR_TABLE_FULL      3u
#define TY_PTA_ERR_POOL_FULL       4u
#define TY_PTA_ERR_BUS             5u
#define TY_PTA_ERR_ABORTED         6u

/* Descriptor: 32 little-endian words, 128 bytes, 128-byte aligned */
#define TY_PTA_DESC_BYTES          128u
#define TY_PTA_DESC_WORDS          32u
#define TY_PTA_DESC_STATUS_OFFSET  96u

/* Word indices */
#define TY_PTA_DW_CTRL             0u
#define TY_PTA_DW_COUNT            1u
#define TY_PTA_DW_SRC_LO           2u
#define TY_PTA_DW_SRC_HI           3u
#define TY_PTA_DW_AUX_LO           4u
#define TY_PTA_DW_AUX_HI           5u
#define TY_PTA_DW_COORD_LO         6u
#define TY_PTA_DW_COORD_HI         7u
#define TY_PTA_DW_KV_LO            8u
#define TY_PTA_DW_KV_HI            9u
#define TY_PTA_DW_OUT_LO           10u
#define TY_PTA_DW_OUT_HI           11u
#define TY_PTA_DW_BIAS_LO          12u
#define TY_PTA_DW_BIAS_HI          13u
#define TY_PTA_DW_POOL             14u
#define TY_PTA_DW_RADIUS_SQ        14u
#define TY_PTA_DW_OUT_SCALE        15u
#define TY_PTA_DW_HEAD_SCALE       16u
#define TY_PTA_DW_STATUS           24u

/* Word 0 */
#define TY_PTA_OP_BUILD            1u
#define TY_PTA_OP_ATTN             2u
#define TY_PTA_DESC_OPCODE_MASK    0xFu
#define TY_PTA_DESC_IRQ            (1u << 8)
#define TY_PTA_DESC_WAIT           (1u << 9)
#define TY_PTA_DESC_BIAS           (1u << 10)
#define TY_PTA_DESC_RADIUS         (1u << 11)
#define TY_PTA_DESC_K_SHIFT        16
#define TY_PTA_DESC_K_MASK         (0x3u << TY_PTA_DESC_K_SHIFT)
#define TY_PTA_DESC_C_LOG2_SHIFT   20
#define TY_PTA_DESC_C_LOG2_MASK    (0x7u << TY_PTA_DESC_C_LOG2_SHIFT)
#define TY_PTA_DESC_H_LOG2_SHIFT   24
#define TY_PTA_DESC_H_LOG2_MASK    (0x3u << TY_PTA_DESC_H_LOG2_SHIFT)
#define TY_PTA_K_8                 0u
#define TY_PTA_K_16                1u
#define TY_PTA_K_32                2u

/* Word 1 */
#define TY_PTA_DESC_COUNT_MASK     0xFFFFu
#define TY_PTA_DESC_EDGE_SHIFT     16
#define TY_PTA_DESC_EDGE_MASK      (0xFu << TY_PTA_DESC_EDGE_SHIFT)

/* Word 14 of a build job */
#define TY_PTA_DESC_POOL_MASK      0xFFFFu

/* Status words, offsets from TY_PTA_DW_STATUS */
#define TY_PTA_ST_CODE             0u
#define TY_PTA_ST_COUNT            1u
#define TY_PTA_ST_VOXELS           2u
#define TY_PTA_ST_CAPPED           2u
#define TY_PTA_ST_PAGES            3u
#define TY_PTA_ST_PAGE_FETCHES     3u
#define TY_PTA_ST_CYCLES           4u
#define TY_PTA_ST_CODE_MASK        0xFFu
#define TY_PTA_ST_WRITTEN          (1u << 31)

/* Alignment in bytes */
#define TY_PTA_ALIGN_ARRAY         32u
#define TY_PTA_ALIGN_COORD         64u
#define TY_PTA_ALIGN_QROW          64u
#define TY_PTA_ALIGN_KV            1024u
#define TY_PTA_ALIGN_OUT           256u
#define TY_PTA_ALIGN_BIAS          1024u

/* Memory layouts */
#define TY_PTA_POINT_BYTES         8u
#define TY_PTA_QROW_BYTES          64u
#define TY_PTA_RECORD_STRIDE       256u
#define TY_PTA_PAGE_BYTES          1024u
#define TY_PTA_PAGE_POINTS         8u
#define TY_PTA_COORD_BLOCK_BYTES   64u
#define TY_PTA_BIAS_OFFSET(o, h)   (32u * (o) + 4u * (h))

/* Output record header flags (byte 7) */
#define TY_PTA_REC_CAP             (1u << 0)
#define TY_PTA_REC_FEW             (1u << 1)
#define TY_PTA_REC_NONE            (1u << 2)

typedef struct {
  uint32_t word[TY_PTA_DESC_WORDS];
} ty_pta_desc_t;

#endif
