// =============================================================================
// sgof_regs.h : Sungrebe-OF register map for software
// =============================================================================

#ifndef SGOF_REGS_H
#define SGOF_REGS_H

#include <stdint.h>

// -----------------------------------------------------------------------------
// Register offsets
// -----------------------------------------------------------------------------
#define SGOF_ID                 0x000u
#define SGOF_CONFIG             0x004u
#define SGOF_CTRL               0x008u
#define SGOF_STATUS             0x00Cu
#define SGOF_STICKY             0x010u
#define SGOF_IRQ_STATUS         0x014u
#define SGOF_IRQ_ENABLE         0x018u
#define SGOF_CPL_INFO           0x020u
#define SGOF_CPL_ADDR           0x024u
#define SGOF_CPL_CYCLES         0x028u
#define SGOF_CPL_POP            0x02Cu
#define SGOF_PREV_BASE          0x040u
#define SGOF_PREV_STRIDE        0x044u
#define SGOF_NEW_BASE           0x048u
#define SGOF_NEW_STRIDE         0x04Cu
#define SGOF_PREV_PYR_BASE      0x050u
#define SGOF_NEW_PYR_BASE       0x054u
#define SGOF_FLOW_BASE          0x058u
#define SGOF_FLOW_STRIDE        0x05Cu
#define SGOF_WORK_BASE          0x060u
#define SGOF_SIZE               0x064u
#define SGOF_ALPHA2             0x068u
#define SGOF_ITERS              0x06Cu
#define SGOF_TAG                0x070u

#define SGOF_ID_VALUE           0x53474F46u

// -----------------------------------------------------------------------------
// CONFIG
// -----------------------------------------------------------------------------
#define SGOF_CONFIG_NUM_STAGES(v)  ((uint32_t)(v) & 0xFu)
#define SGOF_CONFIG_PYR_LEVELS(v)  (((uint32_t)(v) >> 4) & 0xFu)
#define SGOF_CONFIG_MAX_WIDTH(v)   (((uint32_t)(v) >> 16) & 0x7FFu)

// -----------------------------------------------------------------------------
// CTRL
// -----------------------------------------------------------------------------
#define SGOF_CTRL_PUSH          (1u << 0)
#define SGOF_CTRL_ABORT         (1u << 1)
#define SGOF_CTRL_CLEAR         (1u << 2)

// -----------------------------------------------------------------------------
// STATUS
// -----------------------------------------------------------------------------
#define SGOF_STATUS_BUSY        (1u << 0)
#define SGOF_STATUS_HOLD        (1u << 1)
#define SGOF_STATUS_QUEUED(v)   (((uint32_t)(v) >> 2) & 0x7u)
#define SGOF_STATUS_RECORDS(v)  (((uint32_t)(v) >> 5) & 0x7u)

// -----------------------------------------------------------------------------
// STICKY
// -----------------------------------------------------------------------------
#define SGOF_STICKY_QUEUE_FULL  (1u << 0)
#define SGOF_STICKY_HOLD_PUSH   (1u << 1)

// -----------------------------------------------------------------------------
// IRQ_STATUS and IRQ_ENABLE
// -----------------------------------------------------------------------------
#define SGOF_IRQ_DONE           (1u << 0)
#define SGOF_IRQ_ERROR          (1u << 1)
#define SGOF_IRQ_ABORT          (1u << 2)

// -----------------------------------------------------------------------------
// CPL_INFO
// -----------------------------------------------------------------------------
#define SGOF_CPL_TAG(v)         ((uint32_t)(v) & 0xFFFFu)
#define SGOF_CPL_RESULT(v)      (((uint32_t)(v) >> 16) & 0x7u)
#define SGOF_CPL_VALID          (1u << 31)

#define SGOF_RESULT_DONE          0u
#define SGOF_RESULT_INVALID       1u
#define SGOF_RESULT_BUS_ERROR     2u
#define SGOF_RESULT_WINDOW_ERROR  3u
#define SGOF_RESULT_ABORTED       4u

// -----------------------------------------------------------------------------
// Staging fields
// -----------------------------------------------------------------------------
#define SGOF_SIZE_VALUE(width, height) \
  (((uint32_t)(height) << 16) | ((uint32_t)(width) & 0xFFFFu))

#define SGOF_ALPHA2_MASK        0x00FFFFFFu

#define SGOF_ITERS_VALUE(n0, n1, n2, n3)                                    \
  (((uint32_t)(n0) & 0x7Fu) | (((uint32_t)(n1) & 0x7Fu) << 8) |             \
   (((uint32_t)(n2) & 0x7Fu) << 16) | (((uint32_t)(n3) & 0x7Fu) << 24))

#define SGOF_TAG_PYR_ONLY       (1u << 16)
#define SGOF_TAG_VALUE(tag)     ((uint32_t)(tag) & 0xFFFFu)

// -----------------------------------------------------------------------------
// Limits
// -----------------------------------------------------------------------------
#define SGOF_QUEUE_DEPTH        4u
#define SGOF_CPL_DEPTH          5u
#define SGOF_MAX_HEIGHT         4095u
#define SGOF_MIN_LEVEL_DIM      16u
#define SGOF_MAX_ITERS          64u
#define SGOF_ALIGN              16u

// -----------------------------------------------------------------------------
// Buffer sizes
// -----------------------------------------------------------------------------
// Pyramid levels 1 and up hold 16-bit Q8.8 samples, rows padded to 16 bytes
#define SGOF_R16(n)             ((((uint32_t)(n)) + 15u) & ~15u)
#define SGOF_LEVEL_DIM(n, l)    ((((uint32_t)(n)) + (1u << (l)) - 1u) >> (l))
#define SGOF_PYR_LEVEL_BYTES(width, height, l) \
  (SGOF_R16(2u * SGOF_LEVEL_DIM(width, l)) * SGOF_LEVEL_DIM(height, l))

static inline uint32_t sgof_pyramid_bytes(uint32_t width, uint32_t height, uint32_t levels)
{
  uint32_t total = 0u;
  for (uint32_t level = 1u; level < levels; level++) {
    total += SGOF_PYR_LEVEL_BYTES(width, height, level);
  }
  return total;
}

#endif
