/* Balasore-SURF register map: offsets from the APB base and register fields. */
#ifndef BS_REGS_H
#define BS_REGS_H

#include <stdint.h>

#define BS_ID_VALUE 0x42535246u
/* Release 1.1 */
#define BS_VERSION_VALUE 0x00010001u
#define BS_VERSION_MAJOR(v) (((v) >> 16) & 0xFFFFu)
#define BS_VERSION_MINOR(v) ((v) & 0xFFFFu)

/* Global registers */
#define BS_REG_ID 0x000u
#define BS_REG_VERSION 0x004u
#define BS_REG_PARAM0 0x008u
#define BS_REG_PARAM1 0x00Cu
#define BS_REG_CTRL 0x010u
#define BS_REG_STATUS 0x014u
#define BS_REG_CYCLES 0x018u
#define BS_REG_PARAM2 0x01Cu
#define BS_REG_ENG_BUSY(e) (0x020u + 4u * (uint32_t)(e))

/* PARAM0, PARAM1 and PARAM2 fields */
#define BS_PARAM0_NUM_STREAMS(v) ((v) & 0xFu)
#define BS_PARAM0_NUM_ENGINES(v) (((v) >> 4) & 0xFu)
#define BS_PARAM0_ORIENT_EN(v) (((v) >> 8) & 0x1u)
#define BS_PARAM0_OCTAVE2_EN(v) (((v) >> 9) & 0x1u)
#define BS_PARAM0_DET_LANES(v) (((v) >> 10) & 0x3u)
#define BS_PARAM0_QUEUE_DEPTH(v) (((v) >> 16) & 0xFFu)
#define BS_PARAM1_MAX_WIDTH(v) ((v) & 0xFFFFu)
#define BS_PARAM1_MAX_HEIGHT(v) (((v) >> 16) & 0xFFFFu)
#define BS_PARAM2_MATCH_PTS(v) ((v) & 0xFFFFu)

#define BS_CTRL_HALT (1u << 0)
#define BS_STATUS_IDLE (1u << 0)

/* Stream registers, offsets inside the block of stream k */
#define BS_STREAM_BASE(k) (0x100u * ((uint32_t)(k) + 1u))
#define BS_SREG(k, offset) (BS_STREAM_BASE(k) + (offset))

#define BS_SREG_CFG 0x00u
#define BS_SREG_SIZE 0x04u
#define BS_SREG_LINE_PERIOD 0x08u
#define BS_SREG_WEIGHT 0x0Cu
#define BS_SREG_PTS 0x10u
#define BS_SREG_GRID 0x14u
#define BS_SREG_TH_INIT 0x18u
#define BS_SREG_TH_MIN 0x1Cu
#define BS_SREG_TH_MAX 0x20u
#define BS_SREG_TH_GAIN 0x24u
#define BS_SREG_RING_BASE_LO 0x28u
#define BS_SREG_RING_BASE_HI 0x2Cu
#define BS_SREG_RING_SIZE 0x30u
#define BS_SREG_RING_THRESH 0x34u
#define BS_SREG_WIN_BASE_LO 0x38u
#define BS_SREG_WIN_BASE_HI 0x3Cu
#define BS_SREG_WIN_LIMIT_LO 0x40u
#define BS_SREG_WIN_LIMIT_HI 0x44u
#define BS_SREG_ARM 0x48u
#define BS_SREG_EPOCH 0x4Cu
#define BS_SREG_RING_PROD 0x50u
#define BS_SREG_RING_CONS 0x54u
#define BS_SREG_RING_STATUS 0x58u
#define BS_SREG_RING_FINAL 0x5Cu
#define BS_SREG_IRQ_STATUS 0x60u
#define BS_SREG_IRQ_ENABLE 0x64u
#define BS_SREG_ERR_STATUS 0x68u
#define BS_SREG_THRESHOLD 0x6Cu
#define BS_SREG_STAT_CLEAR 0x7Cu
#define BS_SREG_MATCH_CFG 0xC4u
#define BS_SREG_MATCH_BASE_LO 0xC8u
#define BS_SREG_MATCH_BASE_HI 0xCCu
#define BS_SREG_MATCH_SIZE 0xD0u
#define BS_SREG_MATCH_PROD 0xD4u
#define BS_SREG_MATCH_CONS 0xD8u
#define BS_SREG_MATCH_STATUS 0xDCu

/* Statistics. Reading CANDIDATES snapshots the others, the match statistics included. */
#define BS_SREG_STAT_CANDIDATES 0x80u
#define BS_SREG_STAT_ADMITTED 0x84u
#define BS_SREG_STAT_REJ_CELL 0x88u
#define BS_SREG_STAT_REJ_FRAME 0x8Cu
#define BS_SREG_STAT_REJ_QUEUE 0x90u
#define BS_SREG_STAT_EMITTED 0x94u
#define BS_SREG_STAT_DROP_DEADLINE 0x98u
#define BS_SREG_STAT_DROP_RING_FULL 0x9Cu
#define BS_SREG_STAT_DROP_ROW_LOST 0xA0u
#define BS_SREG_STAT_DROP_STALE 0xA4u
#define BS_SREG_STAT_DROP_WINDOW 0xA8u
#define BS_SREG_STAT_DROP_BUS_ERROR 0xACu
#define BS_SREG_STAT_RING_FULL 0xB0u
#define BS_SREG_STAT_INGRESS_ERR 0xB4u
#define BS_SREG_STAT_TIMING_ERR 0xB8u
#define BS_SREG_STAT_OVERRUN_ERR 0xBCu
#define BS_SREG_STAT_FRAMES 0xC0u
#define BS_SREG_STAT_MATCH_ENTRIES 0xE4u
#define BS_SREG_STAT_MATCH_FOUND 0xE8u
#define BS_SREG_STAT_MATCH_NOT_STORED 0xECu
#define BS_SREG_STAT_MATCH_DROP_FULL 0xF0u
#define BS_SREG_STAT_MATCH_DROP_WINDOW 0xF4u
#define BS_SREG_STAT_MATCH_DROP_BUS 0xF8u

/* CFG, SIZE, PTS, GRID */
#define BS_CFG_ENABLE (1u << 0)
#define BS_CFG_UPRIGHT (1u << 1)
#define BS_SIZE(width, height) (((uint32_t)(width) & 0xFFFu) | (((uint32_t)(height) & 0xFFFu) << 16))
#define BS_PTS(min_pts, max_pts) (((uint32_t)(min_pts) & 0xFFFFu) | ((uint32_t)(max_pts) << 16))
#define BS_GRID(grid_x, grid_y) (((uint32_t)(grid_x) & 0x1Fu) | (((uint32_t)(grid_y) & 0x1Fu) << 8))

/* Ring size limits, in records */
#define BS_RING_SIZE_MIN 2u
#define BS_RING_SIZE_MAX 32768u
#define BS_RECORD_BYTES 144u

#define BS_ARM_ARM (1u << 0)

/* EPOCH fields */
#define BS_EPOCH_IN(v) ((v) & 0x3u)
#define BS_EPOCH_OUT(v) (((v) >> 8) & 0x3u)

/* RING_PROD, RING_CONS and RING_FINAL: index and ring epoch */
#define BS_RING_INDEX(v) ((v) & 0xFFFFu)
#define BS_RING_EPOCH(v) (((v) >> 16) & 0x3u)
#define BS_RING_CONS_VALUE(index, epoch) (((uint32_t)(index) & 0xFFFFu) | (((uint32_t)(epoch) & 0x3u) << 16))

/* RING_STATUS fields */
#define BS_RING_STATUS_FILL(v) ((v) & 0x1FFFFu)
#define BS_RING_STATUS_FULL (1u << 24)
#define BS_RING_STATUS_BUS_HALTED (1u << 25)

/* IRQ_STATUS and IRQ_ENABLE */
#define BS_IRQ_FRAME_DONE (1u << 0)
#define BS_IRQ_RING_THRESH (1u << 1)
#define BS_IRQ_ERROR (1u << 2)
#define BS_IRQ_MATCH_DONE (1u << 3)

/* ERR_STATUS */
#define BS_ERR_INGRESS (1u << 0)
#define BS_ERR_TIMING (1u << 1)
#define BS_ERR_OVERRUN (1u << 2)
#define BS_ERR_WINDOW (1u << 3)
#define BS_ERR_BUS (1u << 4)

#define BS_STAT_CLEAR_ALL (1u << 0)

/* MATCH_CFG fields. Out-of-range values are stored as the nearest value in range. */
#define BS_MATCH_CFG_ENABLE (1u << 0)
#define BS_MATCH_CFG_SIGN (1u << 1)
#define BS_MATCH_CFG_SHIFT(v) (((v) >> 4) & 0x7u)
#define BS_MATCH_CFG_RADIUS(v) (((v) >> 8) & 0xFFu)
#define BS_MATCH_CFG_VISIT_MAX(v) (((v) >> 16) & 0xFFu)
#define BS_MATCH_CFG_RATIO(v) (((v) >> 24) & 0xFFu)
#define BS_MATCH_CFG(flags, shift, radius, visit_max, ratio)                  \
    ((uint32_t)(flags) | (((uint32_t)(shift) & 0x7u) << 4) |                \
     (((uint32_t)(radius) & 0xFFu) << 8) |                                    \
     (((uint32_t)(visit_max) & 0xFFu) << 16) | (((uint32_t)(ratio) & 0xFFu) << 24))
#define BS_MATCH_SHIFT_MIN 5u
#define BS_MATCH_SHIFT_MAX 7u
#define BS_MATCH_VISIT_MAX 128u
/* A ratio r of Euclidean distances is round(256 * r * r), so 0.8 is 164 */
#define BS_MATCH_RATIO_0_8 164u

/* MATCH_PROD and MATCH_CONS use the ring index fields above, MATCH_STATUS these */
#define BS_MATCH_STATUS_FILL(v) ((v) & 0x1FFFFu)
#define BS_MATCH_STATUS_FULL (1u << 24)
#define BS_MATCH_ENTRY_BYTES 16u

/* Record slot of ring index i: indices count modulo 2 * ring_size */
static inline uint32_t bs_ring_slot(uint32_t index, uint32_t ring_size)
{
    return (index >= ring_size) ? index - ring_size : index;
}

static inline uint32_t bs_ring_next(uint32_t index, uint32_t ring_size)
{
    return (index + 1u == 2u * ring_size) ? 0u : index + 1u;
}

/* Record header, bytes 0 to 15 of each 144-byte record, little endian */
typedef struct {
    uint16_t x;
    uint16_t y;
    uint8_t scale_code;
    uint8_t flags;
    uint16_t angle;
    uint32_t response;
    uint16_t frame_num;
    uint16_t sigma;
} bs_record_header_t;

#define BS_FLAG_LAP (1u << 0)
#define BS_FLAG_UPRIGHT (1u << 1)

typedef struct {
    bs_record_header_t header;
    int16_t descriptor[64];
} bs_record_t;

/* Match entry, 16 bytes, little endian */
typedef struct {
    uint16_t record_index;
    uint16_t frame_num;
    uint16_t best_index;
    uint8_t flags;
    uint8_t candidates;
    uint32_t best_dist;
    uint32_t second_dist;
} bs_match_entry_t;

#define BS_MATCH_FOUND (1u << 0)
#define BS_MATCH_RATIO (1u << 1)
#define BS_MATCH_NO_PREV (1u << 2)
#define BS_MATCH_PREV_CUT (1u << 3)
#define BS_MATCH_CAPPED (1u << 4)
#define BS_MATCH_DIST_NONE 0xFFFFFFFFu

#endif
