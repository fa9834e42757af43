/* Andalusite-GNN subgraph engine register and descriptor definitions */

#ifndef GNA_SUBGRAPH_REGS_H
#define GNA_SUBGRAPH_REGS_H

#include <stddef.h>
#include <stdint.h>

/* Register offsets */
#define GNA_SUBGRAPH_ID              0x000u
#define GNA_SUBGRAPH_CTRL            0x004u
#define GNA_SUBGRAPH_STATUS          0x008u
#define GNA_SUBGRAPH_IRQ_STATUS      0x00Cu
#define GNA_SUBGRAPH_IRQ_ENABLE      0x010u
#define GNA_SUBGRAPH_RING_BASE_LO    0x014u
#define GNA_SUBGRAPH_RING_BASE_HI    0x018u
#define GNA_SUBGRAPH_RING_SIZE       0x01Cu
#define GNA_SUBGRAPH_RING_HEAD       0x020u
#define GNA_SUBGRAPH_RING_TAIL       0x024u
#define GNA_SUBGRAPH_ERR_CODE        0x028u
#define GNA_SUBGRAPH_ERR_ADDR_LO     0x02Cu
#define GNA_SUBGRAPH_ERR_ADDR_HI     0x030u
#define GNA_SUBGRAPH_ERR_DESC_INDEX  0x034u
#define GNA_SUBGRAPH_ARB_SHARE       0x040u
#define GNA_SUBGRAPH_RD_QUOTA        0x044u

/* Performance counters */
#define GNA_SUBGRAPH_CYCLES          0x100u
#define GNA_SUBGRAPH_SPAN_CYCLES     0x104u
#define GNA_SUBGRAPH_ID_USE          0x108u
#define GNA_SUBGRAPH_SPAN_LOOKUPS    0x10Cu
#define GNA_SUBGRAPH_LIMIT_USE       0x110u
#define GNA_SUBGRAPH_LOOKUPS         0x114u
#define GNA_SUBGRAPH_RD_BYTES_DESC   0x118u
#define GNA_SUBGRAPH_RD_BYTES_WALK   0x11Cu
#define GNA_SUBGRAPH_RD_BYTES_FETCH  0x120u
#define GNA_SUBGRAPH_WR_BYTES        0x124u
#define GNA_SUBGRAPH_BATCHES         0x128u
#define GNA_SUBGRAPH_LOCAL_IDS(hop)  (0x12Cu + 4u * (uint32_t)(hop))
#define GNA_SUBGRAPH_EDGES(hop)      (0x13Cu + 4u * ((uint32_t)(hop) - 1u))
#define GNA_SUBGRAPH_SWEEP_CYCLES    0x148u
#define GNA_SUBGRAPH_STASH_INSERTS   0x14Cu

#define GNA_SUBGRAPH_ID_VALUE        0x474E5301u

/* Reset values */
#define GNA_SUBGRAPH_ARB_SHARE_RESET 0x00040802u
#define GNA_SUBGRAPH_RD_QUOTA_RESET  0x00003010u

/* CTRL fields */
#define GNA_SUBGRAPH_CTRL_ENABLE         (1u << 0)
#define GNA_SUBGRAPH_CTRL_ABORT          (1u << 1)
#define GNA_SUBGRAPH_CTRL_CLEAR_ERROR    (1u << 2)
#define GNA_SUBGRAPH_CTRL_CLEAR_COUNTERS (1u << 3)

/* STATUS fields */
#define GNA_SUBGRAPH_STATUS_BUSY         (1u << 0)
#define GNA_SUBGRAPH_STATUS_ERROR        (1u << 1)
#define GNA_SUBGRAPH_STATUS_EMPTY        (1u << 2)
#define GNA_SUBGRAPH_STATUS_SWEEP        (1u << 3)
#define GNA_SUBGRAPH_STATUS_HOP_SHIFT    4u
#define GNA_SUBGRAPH_STATUS_HOP_MASK     (3u << 4)
#define GNA_SUBGRAPH_STATUS_EPOCH_SHIFT  8u
#define GNA_SUBGRAPH_STATUS_EPOCH_MASK   (0xFu << 8)

/* IRQ_STATUS and IRQ_ENABLE fields */
#define GNA_SUBGRAPH_IRQ_DONE            (1u << 0)
#define GNA_SUBGRAPH_IRQ_ERROR           (1u << 1)

/* RING_BASE_LO holds address bits 31:7 */
#define GNA_SUBGRAPH_RING_BASE_LO_MASK   0xFFFFFF80u

/* ARB_SHARE fields */
#define GNA_SUBGRAPH_SHARE_WALK_SHIFT    0u
#define GNA_SUBGRAPH_SHARE_FETCH_SHIFT   8u
#define GNA_SUBGRAPH_SHARE_WRITE_SHIFT   16u
#define GNA_SUBGRAPH_SHARE_MASK          0xFFu

/* RD_QUOTA fields */
#define GNA_SUBGRAPH_QUOTA_WALK_SHIFT    0u
#define GNA_SUBGRAPH_QUOTA_FETCH_SHIFT   8u
#define GNA_SUBGRAPH_QUOTA_MASK          0x7Fu

/* ERR_CODE fields, also word 0 of the status record */
#define GNA_SUBGRAPH_ERR_CODE_MASK       0xFu
#define GNA_SUBGRAPH_ERR_CLIENT_SHIFT    8u
#define GNA_SUBGRAPH_ERR_CLIENT_MASK     (7u << 8)
#define GNA_SUBGRAPH_ERR_HOP_SHIFT       12u
#define GNA_SUBGRAPH_ERR_HOP_MASK        (3u << 12)

/* Error codes */
#define GNA_SUBGRAPH_ERR_NONE            0u
#define GNA_SUBGRAPH_ERR_RD_SLVERR       1u
#define GNA_SUBGRAPH_ERR_RD_DECERR       2u
#define GNA_SUBGRAPH_ERR_WR_SLVERR       3u
#define GNA_SUBGRAPH_ERR_WR_DECERR       4u
#define GNA_SUBGRAPH_ERR_INDEX_RANGE     5u
#define GNA_SUBGRAPH_ERR_ROW_PTR         6u
#define GNA_SUBGRAPH_ERR_DESCRIPTOR      7u
#define GNA_SUBGRAPH_ERR_ABORT           8u
#define GNA_SUBGRAPH_ERR_VERTEX_CAPACITY 9u
#define GNA_SUBGRAPH_ERR_EDGE_CAPACITY   10u
#define GNA_SUBGRAPH_ERR_TABLE_OVERFLOW  11u

/* Error clients */
#define GNA_SUBGRAPH_CLIENT_DESC         0u
#define GNA_SUBGRAPH_CLIENT_WALK         1u
#define GNA_SUBGRAPH_CLIENT_FETCH        2u
#define GNA_SUBGRAPH_CLIENT_TABLE        3u
#define GNA_SUBGRAPH_CLIENT_WRITE        4u
#define GNA_SUBGRAPH_CLIENT_STATUS       5u
#define GNA_SUBGRAPH_CLIENT_HOST         6u
#define GNA_SUBGRAPH_CLIENT_CMD          7u

/* Limits */
#define GNA_SUBGRAPH_MAX_VERTICES        16384u
#define GNA_SUBGRAPH_MAX_SEEDS           4096u
#define GNA_SUBGRAPH_MAX_HOPS            3u
#define GNA_SUBGRAPH_MAX_FANOUT          32u
#define GNA_SUBGRAPH_MAX_VERTEX_COUNT    (1u << 24)
#define GNA_SUBGRAPH_MAX_EDGES           524288u

#define GNA_SUBGRAPH_DESC_BYTES          128u

/* Descriptor field offsets */
#define GNA_SUBGRAPH_DESC_CONTROL          0x00u
#define GNA_SUBGRAPH_DESC_SIZES            0x04u
#define GNA_SUBGRAPH_DESC_VERTEX_COUNT     0x08u
#define GNA_SUBGRAPH_DESC_SEED_LIST_ADDR   0x0Cu
#define GNA_SUBGRAPH_DESC_ROW_PTR_ADDR     0x10u
#define GNA_SUBGRAPH_DESC_COL_IDX_ADDR     0x14u
#define GNA_SUBGRAPH_DESC_EDGE_WEIGHT_ADDR 0x18u
#define GNA_SUBGRAPH_DESC_SEED_MAP_ADDR    0x1Cu
#define GNA_SUBGRAPH_DESC_VERTEX_LIST_ADDR 0x20u
#define GNA_SUBGRAPH_DESC_HOP(hop)         (0x24u + 0x14u * ((uint32_t)(hop) - 1u))
#define GNA_SUBGRAPH_DESC_STATUS           0x60u

/* Fields of hop h, from GNA_SUBGRAPH_DESC_HOP(h) */
#define GNA_SUBGRAPH_HOP_SAMPLE_SEED          0x00u
#define GNA_SUBGRAPH_HOP_LIMITS               0x04u
#define GNA_SUBGRAPH_HOP_OUT_ROW_PTR_ADDR     0x08u
#define GNA_SUBGRAPH_HOP_OUT_COL_IDX_ADDR     0x0Cu
#define GNA_SUBGRAPH_HOP_OUT_EDGE_WEIGHT_ADDR 0x10u
#define GNA_SUBGRAPH_HOP_BYTES                0x14u

/* CONTROL fields */
#define GNA_SUBGRAPH_CONTROL_HOPS_MASK     0x3u
#define GNA_SUBGRAPH_CONTROL_EDGE_WEIGHT   (1u << 4)

/* SIZES fields */
#define GNA_SUBGRAPH_SIZES_SEEDS_MASK      0x1FFFu
#define GNA_SUBGRAPH_SIZES_CAPACITY_SHIFT  16u
#define GNA_SUBGRAPH_SIZES_CAPACITY_MASK   (0x7FFFu << 16)

/* HOP_LIMITS fields */
#define GNA_SUBGRAPH_LIMITS_FANOUT_MASK    0x3Fu
#define GNA_SUBGRAPH_LIMITS_EDGES_SHIFT    8u
#define GNA_SUBGRAPH_LIMITS_EDGES_MASK     (0xFFFFFu << 8)

/* Address fields hold bits 39:8, so arrays start on 256-byte boundaries */
#define GNA_SUBGRAPH_ADDR_SHIFT            8u
#define GNA_SUBGRAPH_ADDR_ALIGN            256u
#define GNA_SUBGRAPH_ADDR_FIELD(addr)      ((uint32_t)((uint64_t)(addr) >> 8))

/* Per-hop descriptor fields */
typedef struct {
  uint32_t sample_seed;
  uint32_t limits;
  uint32_t out_row_ptr_addr;
  uint32_t out_col_idx_addr;
  uint32_t out_edge_weight_addr;
} gna_subgraph_hop_t;

/* Batch descriptor as it lies in the ring */
typedef struct {
  uint32_t control;
  uint32_t sizes;
  uint32_t vertex_count;
  uint32_t seed_list_addr;
  uint32_t row_ptr_addr;
  uint32_t col_idx_addr;
  uint32_t edge_weight_addr;
  uint32_t seed_map_addr;
  uint32_t vertex_list_addr;
  gna_subgraph_hop_t hop[3];
  uint32_t status_code;
  uint32_t status_err_addr_lo;
  uint32_t status_vertices_01;
  uint32_t status_vertices_23;
  uint32_t status_edges[3];
  uint32_t status_cycles;
} gna_subgraph_desc_t;

_Static_assert(sizeof(gna_subgraph_hop_t) == GNA_SUBGRAPH_HOP_BYTES, "hop fields size");
_Static_assert(sizeof(gna_subgraph_desc_t) == GNA_SUBGRAPH_DESC_BYTES, "descriptor size");
_Static_assert(offsetof(gna_subgraph_desc_t, hop) == GNA_SUBGRAPH_DESC_HOP(1), "hop fields offset");
_Static_assert(offsetof(gna_subgraph_desc_t, status_code) == GNA_SUBGRAPH_DESC_STATUS,
               "status record offset");

/* Status record word 0, beside the ERR_CODE fields */
#define GNA_SUBGRAPH_STATUS_REC_ADDR_HI_SHIFT 16u
#define GNA_SUBGRAPH_STATUS_REC_ADDR_HI_MASK  (0xFFu << 16)
#define GNA_SUBGRAPH_STATUS_REC_DONE          (1u << 31)

/* Status record vertex counts, two per word */
#define GNA_SUBGRAPH_STATUS_REC_COUNT_MASK    0xFFFFu
#define GNA_SUBGRAPH_STATUS_REC_COUNT_SHIFT   16u

#endif
