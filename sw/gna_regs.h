/* Andalusite-GNN register and descriptor definitions */

#ifndef GNA_REGS_H
#define GNA_REGS_H

#include <stdint.h>

/* Register offsets */
#define GNA_ID              0x000u
#define GNA_CTRL            0x004u
#define GNA_STATUS          0x008u
#define GNA_IRQ_STATUS      0x00Cu
#define GNA_IRQ_ENABLE      0x010u
#define GNA_RING_BASE_LO    0x014u
#define GNA_RING_BASE_HI    0x018u
#define GNA_RING_SIZE       0x01Cu
#define GNA_RING_HEAD       0x020u
#define GNA_RING_TAIL       0x024u
#define GNA_ERR_CODE        0x028u
#define GNA_ERR_ADDR_LO     0x02Cu
#define GNA_ERR_ADDR_HI     0x030u
#define GNA_ERR_DESC_INDEX  0x034u
#define GNA_ARB_SHARE       0x040u
#define GNA_RD_QUOTA        0x044u

/* Performance counters */
#define GNA_AGG_CYCLES      0x100u
#define GNA_COMB_CYCLES     0x104u
#define GNA_LANE_BUSY       0x108u
#define GNA_RD_BUSY         0x10Cu
#define GNA_RD_BYTES_DESC   0x110u
#define GNA_RD_BYTES_EDGE   0x114u
#define GNA_RD_BYTES_GATHER 0x118u
#define GNA_RD_BYTES_WEIGHT 0x11Cu
#define GNA_WR_BYTES        0x120u
#define GNA_ARRAY_CYCLES    0x124u
#define GNA_MAC_CYCLES      0x128u
#define GNA_WINDOW_HITS     0x12Cu
#define GNA_WINDOW_MISSES   0x130u
#define GNA_JOBS            0x134u
#define GNA_TILES           0x138u
#define GNA_WEIGHT_WAIT     0x13Cu

#define GNA_ID_VALUE        0x474E4101u

/* CTRL fields */
#define GNA_CTRL_ENABLE         (1u << 0)
#define GNA_CTRL_ABORT          (1u << 1)
#define GNA_CTRL_CLEAR_ERROR    (1u << 2)
#define GNA_CTRL_CLEAR_COUNTERS (1u << 3)

/* STATUS fields */
#define GNA_STATUS_BUSY         (1u << 0)
#define GNA_STATUS_ERROR        (1u << 1)
#define GNA_STATUS_EMPTY        (1u << 2)
#define GNA_STATUS_PASS_SHIFT   4u
#define GNA_STATUS_PASS_MASK    (3u << 4)

/* IRQ_STATUS and IRQ_ENABLE fields */
#define GNA_IRQ_DONE            (1u << 0)
#define GNA_IRQ_ERROR           (1u << 1)

/* ERR_CODE fields */
#define GNA_ERR_CODE_MASK       0xFu
#define GNA_ERR_CLIENT_SHIFT    8u
#define GNA_ERR_CLIENT_MASK     (7u << 8)

/* Error codes */
#define GNA_ERR_NONE            0u
#define GNA_ERR_RD_SLVERR       1u
#define GNA_ERR_RD_DECERR       2u
#define GNA_ERR_WR_SLVERR       3u
#define GNA_ERR_WR_DECERR       4u
#define GNA_ERR_INDEX_RANGE     5u
#define GNA_ERR_ROW_PTR         6u
#define GNA_ERR_DESCRIPTOR      7u
#define GNA_ERR_ABORT           8u

/* Error clients */
#define GNA_CLIENT_DESC         0u
#define GNA_CLIENT_EDGE         1u
#define GNA_CLIENT_GATHER       2u
#define GNA_CLIENT_WEIGHT       3u
#define GNA_CLIENT_WRITE        4u
#define GNA_CLIENT_STATUS       5u
#define GNA_CLIENT_HOST         6u
#define GNA_CLIENT_CMD          7u

/* Descriptor FLAGS fields */
#define GNA_FLAG_COMBINE_FIRST  (1u << 0)
#define GNA_FLAG_AGG_SHIFT      1u
#define GNA_FLAG_AGG_SUM        (0u << 1)
#define GNA_FLAG_AGG_MEAN       (1u << 1)
#define GNA_FLAG_AGG_MAX        (2u << 1)
#define GNA_FLAG_SELF           (1u << 3)
#define GNA_FLAG_EDGE_WEIGHT    (1u << 4)
#define GNA_FLAG_SKIP           (1u << 5)
#define GNA_FLAG_RELU           (1u << 6)
#define GNA_FLAG_CONCENTRATED   (1u << 7)
#define GNA_FLAG_OUT_BITMAP     (1u << 8)

#define GNA_DESC_BYTES          256u

/* Job descriptor as it lies in the ring */
typedef struct {
  uint32_t flags;
  uint16_t d_in;
  uint16_t d_out;
  uint32_t vertex_count;
  uint32_t dst_first;
  uint32_t dst_count;
  uint32_t src_first;
  uint32_t src_count;
  uint8_t  sample_limit;
  uint8_t  threshold;
  uint8_t  self_factor;
  uint8_t  reserved_sample;
  uint32_t seed;
  uint16_t agg_scale;
  uint8_t  agg_shift;
  uint8_t  reserved_quant;
  uint32_t feat_stride;
  uint32_t out_stride;
  uint32_t inter_stride;
  uint32_t reserved_stride;
  uint64_t row_ptr_addr;
  uint64_t col_idx_addr;
  uint64_t edge_weight_addr;
  uint64_t feat_addr;
  uint64_t feat_bitmap_addr;
  uint64_t weight_addr;
  uint64_t bias_addr;
  uint64_t scale_addr;
  uint64_t out_addr;
  uint64_t out_bitmap_addr;
  uint64_t inter_addr;
  uint64_t inter_bitmap_addr;
  uint8_t  reserved[0x48];
  uint32_t status_code;
  uint32_t status_tiles;
  uint32_t status_err_addr_lo;
  uint32_t status_err_addr_hi;
  uint32_t status_agg_cycles;
  uint32_t status_comb_cycles;
  uint32_t status_reserved[2];
} gna_desc_t;

_Static_assert(sizeof(gna_desc_t) == GNA_DESC_BYTES, "descriptor size");

/* Status record word 0 */
#define GNA_STATUS_REC_DONE     (1u << 31)

#endif
