/* =============================================================================
 * dsk_regs.h : Doeskin-SpTC registers and descriptor layout
 * ============================================================================= */

#ifndef DSK_REGS_H
#define DSK_REGS_H

#include <stddef.h>
#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Register offsets, 32-bit registers in a 4 KiB region
 * -------------------------------------------------------------------------- */
#define DSK_ID              0x000u
#define DSK_VERSION         0x004u
#define DSK_CTRL            0x008u
#define DSK_STATUS          0x00Cu
#define DSK_RING_BASE_LO    0x010u
#define DSK_RING_BASE_HI    0x014u
#define DSK_RING_HEAD       0x018u
#define DSK_RING_TAIL       0x01Cu
#define DSK_IRQ_STATUS      0x020u
#define DSK_IRQ_ENABLE      0x024u
#define DSK_ERR_CAUSE       0x030u
#define DSK_ERR_ADDR_LO     0x034u
#define DSK_ERR_ADDR_HI     0x038u
#define DSK_ERR_NNZ         0x03Cu
#define DSK_PART_ALPHA      0x040u
#define DSK_PART_LAMBDA_CUT 0x044u
#define DSK_PART_LAMBDA_B   0x048u
#define DSK_PART_BUDGET     0x04Cu
#define DSK_PART_CAP        0x050u
#define DSK_PART_CTRL       0x054u
#define DSK_PART_MOVE_COST  0x058u
#define DSK_WIN_CTRL        0x05Cu

/* Counter i: low word at DSK_CNT_LO(i), whose read captures the high word
 * returned by DSK_CNT_HI(i). */
#define DSK_CNT_BASE        0x100u
#define DSK_CNT_LO(i)       (DSK_CNT_BASE + 8u * (uint32_t)(i))
#define DSK_CNT_HI(i)       (DSK_CNT_BASE + 8u * (uint32_t)(i) + 4u)

/* -----------------------------------------------------------------------------
 * Register values and fields
 * -------------------------------------------------------------------------- */
#define DSK_ID_VALUE        0x44534B54u
#define DSK_VERSION_VALUE   0x00010000u

#define DSK_CTRL_ENABLE     (1u << 0)
#define DSK_CTRL_ABORT      (1u << 1)
#define DSK_CTRL_RESUME     (1u << 2)

#define DSK_STATUS_BUSY     (1u << 0)
#define DSK_STATUS_HALTED   (1u << 1)
#define DSK_STATUS_INIT     (1u << 2)
#define DSK_STATUS_CAUSE_SHIFT 4
#define DSK_STATUS_CAUSE_MASK  (0xFu << DSK_STATUS_CAUSE_SHIFT)

#define DSK_RING_BASE_ALIGN 128u
#define DSK_RING_INDEX_MASK 0x3Fu
#define DSK_RING_ENTRIES    64u

#define DSK_IRQ_DONE        (1u << 0)
#define DSK_IRQ_ERROR       (1u << 1)

#define DSK_ERR_CAUSE_SHIFT  0
#define DSK_ERR_CAUSE_MASK   (0xFu << DSK_ERR_CAUSE_SHIFT)
#define DSK_ERR_DETAIL_SHIFT 8
#define DSK_ERR_DETAIL_MASK  (0xFFu << DSK_ERR_DETAIL_SHIFT)
#define DSK_ERR_RESP_SHIFT   16
#define DSK_ERR_RESP_MASK    (0x3u << DSK_ERR_RESP_SHIFT)

#define DSK_PART_FIELD_MASK  0xFFFFu
#define DSK_PART_CTRL_YIELD  (1u << 0)

/* C_LEVEL in eighths of the accumulator rows; 0 and values above 8 act as 8 */
#define DSK_WIN_CTRL_C_LEVEL_SHIFT 0
#define DSK_WIN_CTRL_C_LEVEL_MASK  (0xFu << DSK_WIN_CTRL_C_LEVEL_SHIFT)

/* reset values of the partition registers */
#define DSK_PART_ALPHA_RESET      0x0100u
#define DSK_PART_LAMBDA_CUT_RESET 0x0100u
#define DSK_PART_LAMBDA_B_RESET   0x0004u
#define DSK_PART_BUDGET_RESET     0x2000u
#define DSK_PART_CAP_RESET        0x0126u
#define DSK_PART_MOVE_COST_RESET  0x0400u
#define DSK_WIN_CTRL_RESET        0x0004u

/* -----------------------------------------------------------------------------
 * Counters
 * -------------------------------------------------------------------------- */
enum dsk_counter {
  DSK_CNT_CYCLES      = 0,
  DSK_CNT_ACTIVE      = 1,
  DSK_CNT_LANE_BUSY   = 2,
  DSK_CNT_B_ROWS      = 3,
  DSK_CNT_B_LINES     = 4,
  DSK_CNT_WIN_KEYS    = 5,
  DSK_CNT_WINDOWS     = 6,
  DSK_CNT_CLOSE_NNZ   = 7,
  DSK_CNT_CLOSE_BCAP  = 8,
  DSK_CNT_CLOSE_CCAP  = 9,
  DSK_CNT_CLOSE_HASH  = 10,
  DSK_CNT_STALL_COORD = 11,
  DSK_CNT_STALL_QUEUE = 12,
  DSK_CNT_STALL_SLOT  = 13,
  DSK_CNT_STALL_ROW   = 14,
  DSK_CNT_STALL_DRAIN = 15,
  DSK_CNT_MERGES      = 16,
  DSK_CNT_RD_BEATS    = 17,
  DSK_CNT_IDLE_WINDOW = 18,
  DSK_CNT_IDLE_TAIL   = 19,
  DSK_CNT_IDLE_BLINE  = 20,
  DSK_CNT_IDLE_HOLD   = 21,
  DSK_CNT_IDLE_DRAIN  = 22,
  DSK_CNT_C_EVICT     = 23,
  DSK_CNT_C_MOVE      = 24,
  DSK_CNT_IDLE_SLOT   = 25,
  DSK_N_COUNTERS      = 26
};

/* -----------------------------------------------------------------------------
 * Codes
 * -------------------------------------------------------------------------- */
enum dsk_format {
  DSK_FMT_FP32 = 0,
  DSK_FMT_BF16 = 1,
  DSK_FMT_FP16 = 2,
  DSK_FMT_E4M3 = 3,
  DSK_FMT_E5M2 = 4,
  DSK_FMT_INT8 = 5
};

enum dsk_cause {
  DSK_CAUSE_NONE  = 0,
  DSK_CAUSE_DESC  = 1,
  DSK_CAUSE_INDEX = 2,
  DSK_CAUSE_RDERR = 3,
  DSK_CAUSE_WRERR = 4,
  DSK_CAUSE_ABORT = 5
};

/* detail of DSK_CAUSE_DESC: the first failing check */
enum dsk_desc_field {
  DSK_FIELD_ORDER    = 1,
  DSK_FIELD_CMASK    = 2,
  DSK_FIELD_EXTENT   = 3,
  DSK_FIELD_KEYWIDTH = 4,
  DSK_FIELD_K        = 5,
  DSK_FIELD_FORMAT   = 6,
  DSK_FIELD_ALIGN    = 7,
  DSK_FIELD_STRIDE   = 8,
  DSK_FIELD_ADDR     = 9,
  DSK_FIELD_OVERLAP  = 10
};

/* detail of DSK_CAUSE_RDERR and DSK_CAUSE_WRERR: the stream */
enum dsk_stream {
  DSK_STREAM_DESC         = 0,
  DSK_STREAM_COORD        = 1,
  DSK_STREAM_ROW          = 2,
  DSK_STREAM_MERGE_READ   = 3,
  DSK_STREAM_MERGE_WRITE  = 4,
  DSK_STREAM_STATUS_WRITE = 5
};

/* -----------------------------------------------------------------------------
 * Descriptor, 128 bytes, little-endian, 128-byte aligned
 * -------------------------------------------------------------------------- */
#define DSK_MAX_ORDER 6u
#define DSK_MAX_K     512u
#define DSK_KEY_LIMIT (1ull << 48)

struct dsk_desc {
  uint8_t  order;                    /* 0x00, 2 to 6 */
  uint8_t  format;                   /* 0x01, enum dsk_format */
  uint8_t  cmask;                    /* 0x02, contraction modes, 1 to 3 bits */
  uint8_t  reserved_03;              /* 0x03 */
  uint16_t k;                        /* 0x04, 1 to 512 */
  uint16_t reserved_06;              /* 0x06 */
  uint32_t nnz;                      /* 0x08 */
  uint32_t status;                   /* 0x0C, written by the block */
  uint32_t extent[DSK_MAX_ORDER];    /* 0x10 */
  uint64_t val_base;                 /* 0x28 */
  uint64_t b_base;                   /* 0x30 */
  uint64_t b_stride;                 /* 0x38 */
  uint64_t c_base;                   /* 0x40 */
  uint64_t c_stride;                 /* 0x48 */
  uint64_t idx_base[DSK_MAX_ORDER];  /* 0x50 */
};

_Static_assert(sizeof(struct dsk_desc) == 128, "descriptor is 128 bytes");
_Static_assert(offsetof(struct dsk_desc, status) == 0x0C, "STATUS at 0x0C");
_Static_assert(offsetof(struct dsk_desc, extent) == 0x10, "EXTENT at 0x10");
_Static_assert(offsetof(struct dsk_desc, val_base) == 0x28, "VAL_BASE at 0x28");
_Static_assert(offsetof(struct dsk_desc, idx_base) == 0x50, "IDX_BASE at 0x50");

/* descriptor STATUS word */
#define DSK_DESC_DONE          (1u << 0)
#define DSK_DESC_ERROR         (1u << 1)
#define DSK_DESC_CAUSE_SHIFT   4
#define DSK_DESC_CAUSE_MASK    (0xFu << DSK_DESC_CAUSE_SHIFT)
#define DSK_DESC_DETAIL_SHIFT  8
#define DSK_DESC_DETAIL_MASK   (0xFFu << DSK_DESC_DETAIL_SHIFT)

#endif /* DSK_REGS_H */
