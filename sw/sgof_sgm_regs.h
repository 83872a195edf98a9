// =============================================================================
// sgof_sgm_regs.h : stereo engine register map for software
// =============================================================================

#ifndef SGOF_SGM_REGS_H
#define SGOF_SGM_REGS_H

#include <stdint.h>

// -----------------------------------------------------------------------------
// Register offsets
// -----------------------------------------------------------------------------
#define SGOF_SGM_ID             0x000u
#define SGOF_SGM_CONFIG         0x004u
#define SGOF_SGM_CTRL           0x008u
#define SGOF_SGM_STATUS         0x00Cu
#define SGOF_SGM_STICKY         0x010u
#define SGOF_SGM_IRQ_STATUS     0x014u
#define SGOF_SGM_IRQ_ENABLE     0x018u
#define SGOF_SGM_CPL_INFO       0x020u
#define SGOF_SGM_CPL_ADDR       0x024u
#define SGOF_SGM_CPL_CYCLES     0x028u
#define SGOF_SGM_CPL_POP        0x02Cu
#define SGOF_SGM_LEFT_BASE      0x040u
#define SGOF_SGM_LEFT_STRIDE    0x044u
#define SGOF_SGM_RIGHT_BASE     0x048u
#define SGOF_SGM_RIGHT_STRIDE   0x04Cu
#define SGOF_SGM_OUT_BASE       0x050u
#define SGOF_SGM_OUT_STRIDE     0x054u
#define SGOF_SGM_SIZE           0x058u
#define SGOF_SGM_MATCH          0x05Cu
#define SGOF_SGM_TAG            0x060u

#define SGOF_SGM_ID_VALUE       0x5347534Du

// -----------------------------------------------------------------------------
// CONFIG
// -----------------------------------------------------------------------------
#define SGOF_SGM_CONFIG_MAX_DISP(v)   ((uint32_t)(v) & 0xFFu)
#define SGOF_SGM_CONFIG_MAX_WIDTH(v)  (((uint32_t)(v) >> 16) & 0x7FFu)

// -----------------------------------------------------------------------------
// CTRL
// -----------------------------------------------------------------------------
#define SGOF_SGM_CTRL_PUSH      (1u << 0)
#define SGOF_SGM_CTRL_ABORT     (1u << 1)

// -----------------------------------------------------------------------------
// STATUS
// -----------------------------------------------------------------------------
#define SGOF_SGM_STATUS_BUSY        (1u << 0)
#define SGOF_SGM_STATUS_QUEUED(v)   (((uint32_t)(v) >> 2) & 0x7u)
#define SGOF_SGM_STATUS_RECORDS(v)  (((uint32_t)(v) >> 5) & 0x7u)

// -----------------------------------------------------------------------------
// STICKY
// -----------------------------------------------------------------------------
#define SGOF_SGM_STICKY_QUEUE_FULL  (1u << 0)

// -----------------------------------------------------------------------------
// IRQ_STATUS and IRQ_ENABLE
// -----------------------------------------------------------------------------
#define SGOF_SGM_IRQ_DONE       (1u << 0)
#define SGOF_SGM_IRQ_ERROR      (1u << 1)
#define SGOF_SGM_IRQ_ABORT      (1u << 2)

// -----------------------------------------------------------------------------
// CPL_INFO
// -----------------------------------------------------------------------------
#define SGOF_SGM_CPL_TAG(v)     ((uint32_t)(v) & 0xFFFFu)
#define SGOF_SGM_CPL_RESULT(v)  (((uint32_t)(v) >> 16) & 0x7u)
#define SGOF_SGM_CPL_VALID      (1u << 31)

#define SGOF_SGM_RESULT_DONE          0u
#define SGOF_SGM_RESULT_INVALID       1u
#define SGOF_SGM_RESULT_BUS_ERROR     2u
#define SGOF_SGM_RESULT_WINDOW_ERROR  3u
#define SGOF_SGM_RESULT_ABORTED       4u

// -----------------------------------------------------------------------------
// Staging fields
// -----------------------------------------------------------------------------
#define SGOF_SGM_SIZE_VALUE(width, height) \
  (((uint32_t)(height) << 16) | ((uint32_t)(width) & 0xFFFFu))

#define SGOF_SGM_MATCH_VALUE(ndisp, p1, p2, lr_max, lr_en)                  \
  (((uint32_t)(ndisp) & 0xFFu) | (((uint32_t)(p1) & 0x7Fu) << 8) |          \
   (((uint32_t)(p2) & 0x7Fu) << 16) | (((uint32_t)(lr_max) & 0x3u) << 24) | \
   (((uint32_t)(lr_en) & 0x1u) << 28))

#define SGOF_SGM_MATCH_MASK     0x137F7FFFu
#define SGOF_SGM_TAG_VALUE(tag) ((uint32_t)(tag) & 0xFFFFu)

// -----------------------------------------------------------------------------
// Limits
// -----------------------------------------------------------------------------
#define SGOF_SGM_QUEUE_DEPTH    4u
#define SGOF_SGM_CPL_DEPTH      5u
#define SGOF_SGM_MIN_NDISP      32u
#define SGOF_SGM_NDISP_STEP     16u
#define SGOF_SGM_MIN_HEIGHT     8u
#define SGOF_SGM_MAX_HEIGHT     4095u
#define SGOF_SGM_ALIGN          16u

// -----------------------------------------------------------------------------
// Buffer sizes
// -----------------------------------------------------------------------------
// Each frame spans stride * H bytes, and the map OUT_STRIDE * H bytes with
// OUT_STRIDE at least 2 W.
#define SGOF_SGM_FRAME_BYTES(stride, height)  ((uint64_t)(stride) * (uint64_t)(height))
#define SGOF_SGM_MAP_MIN_STRIDE(width)        ((((uint32_t)(width) * 2u) + 15u) & ~15u)

#endif
