// =============================================================================
// cq_regs.h  Register map and record layout of Chandalar-QEC
// =============================================================================

#ifndef CQ_REGS_H
#define CQ_REGS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Register addresses
// -----------------------------------------------------------------------------
#define CQ_REG_ID             0x000u
#define CQ_REG_PARAM          0x004u
#define CQ_REG_CTRL           0x008u
#define CQ_REG_ACT_ROUND      0x00Cu
#define CQ_REG_ARM_STATUS     0x010u
#define CQ_REG_EPOCH          0x014u
#define CQ_REG_ERR_STATUS     0x020u
#define CQ_REG_IRQ_ENABLE     0x024u
#define CQ_REG_CNT_ACCEPTED   0x030u
#define CQ_REG_CNT_RECORDS    0x034u
#define CQ_REG_CNT_DROPPED    0x038u
#define CQ_REG_CNT_DISCARDED  0x03Cu
#define CQ_REG_WORST_BACKLOG  0x040u
#define CQ_REG_WORST_LATENCY  0x044u
#define CQ_REG_BACKLOG        0x048u

#define CQ_SHADOW_BASE        0x400u
#define CQ_ACTIVE_BASE        0x800u
#define CQ_WINDOW_SIZE        0x400u

#define CQ_ID_VALUE           0x43514543u

// -----------------------------------------------------------------------------
// PARAM fields
// -----------------------------------------------------------------------------
#define CQ_PARAM_MAX_DISTANCE_SHIFT  0
#define CQ_PARAM_MAX_DISTANCE_MASK   0x0000001Fu
#define CQ_PARAM_POOL_DEPTH_SHIFT    8
#define CQ_PARAM_POOL_DEPTH_MASK     0x0000FF00u
#define CQ_PARAM_DESC_DEPTH_SHIFT    16
#define CQ_PARAM_DESC_DEPTH_MASK     0x00FF0000u
#define CQ_PARAM_GROW_LANES_SHIFT    24
#define CQ_PARAM_GROW_LANES_MASK     0x07000000u

// Free slots of the event pool at which shedding ends, POOL_RESUME of
// cq_pkg, half of the POOL_DEPTH field
#define CQ_POOL_RESUME               32u

// -----------------------------------------------------------------------------
// CTRL bits
// -----------------------------------------------------------------------------
#define CQ_CTRL_ARM_BIT       0
#define CQ_CTRL_DISARM_BIT    1
#define CQ_CTRL_ARM           (1u << CQ_CTRL_ARM_BIT)
#define CQ_CTRL_DISARM        (1u << CQ_CTRL_DISARM_BIT)

// -----------------------------------------------------------------------------
// ARM_STATUS fields
// -----------------------------------------------------------------------------
#define CQ_ARM_STATUS_STATE_SHIFT        0
#define CQ_ARM_STATUS_STATE_MASK         0x00000003u
#define CQ_ARM_STATUS_DISARM_HELD_BIT    2
#define CQ_ARM_STATUS_DISARM_HELD        (1u << CQ_ARM_STATUS_DISARM_HELD_BIT)
#define CQ_ARM_STATUS_CLAIM_BIT          3
#define CQ_ARM_STATUS_CLAIM              (1u << CQ_ARM_STATUS_CLAIM_BIT)
#define CQ_ARM_STATUS_REASON_SHIFT       4
#define CQ_ARM_STATUS_REASON_MASK        0x000000F0u
#define CQ_ARM_STATUS_ACTIVE_BANK_BIT    8
#define CQ_ARM_STATUS_ACTIVE_BANK        (1u << CQ_ARM_STATUS_ACTIVE_BANK_BIT)
#define CQ_ARM_STATUS_BANK0_LOCKED_BIT   9
#define CQ_ARM_STATUS_BANK0_LOCKED       (1u << CQ_ARM_STATUS_BANK0_LOCKED_BIT)
#define CQ_ARM_STATUS_BANK1_LOCKED_BIT   10
#define CQ_ARM_STATUS_BANK1_LOCKED       (1u << CQ_ARM_STATUS_BANK1_LOCKED_BIT)

#define CQ_ARM_IDLE           0u
#define CQ_ARM_VALIDATING     1u
#define CQ_ARM_PENDING        2u

// Rejection reason codes
#define CQ_REJECT_NONE        0u
#define CQ_REJECT_DISTANCE    1u
#define CQ_REJECT_WINDOW      2u
#define CQ_REJECT_MASK        3u
#define CQ_REJECT_CUT         4u
#define CQ_REJECT_PENDING     5u
#define CQ_REJECT_LATE        6u
#define CQ_REJECT_BUSY        7u
#define CQ_REJECT_SUSTAIN     8u

// -----------------------------------------------------------------------------
// EPOCH fields
// -----------------------------------------------------------------------------
#define CQ_EPOCH_NUMBER_SHIFT       0
#define CQ_EPOCH_NUMBER_MASK        0x000000FFu
#define CQ_EPOCH_ACTIVE_BANK_BIT    8
#define CQ_EPOCH_ACTIVE_BANK        (1u << CQ_EPOCH_ACTIVE_BANK_BIT)

// -----------------------------------------------------------------------------
// ERR_STATUS and IRQ_ENABLE bits
// -----------------------------------------------------------------------------
#define CQ_ERR_OVERRUN_BIT       0
#define CQ_ERR_GAP_BIT           1
#define CQ_ERR_DISCARD_BIT       2
#define CQ_ERR_MALFORMED_BIT     3
#define CQ_ERR_REJECT_BIT        4
#define CQ_ERR_BACKPRESSURE_BIT  5
#define CQ_ERR_ACTIVATION_BIT    6
#define CQ_ERR_BITS              7

#define CQ_ERR_OVERRUN           (1u << CQ_ERR_OVERRUN_BIT)
#define CQ_ERR_GAP               (1u << CQ_ERR_GAP_BIT)
#define CQ_ERR_DISCARD           (1u << CQ_ERR_DISCARD_BIT)
#define CQ_ERR_MALFORMED         (1u << CQ_ERR_MALFORMED_BIT)
#define CQ_ERR_REJECT            (1u << CQ_ERR_REJECT_BIT)
#define CQ_ERR_BACKPRESSURE      (1u << CQ_ERR_BACKPRESSURE_BIT)
#define CQ_ERR_ACTIVATION        (1u << CQ_ERR_ACTIVATION_BIT)
#define CQ_ERR_ALL               0x0000007Fu

// -----------------------------------------------------------------------------
// Bank window offsets
// -----------------------------------------------------------------------------
#define CQ_BANK_GEOMETRY       0x000u
#define CQ_BANK_SPATIAL_X      0x040u
#define CQ_BANK_SPATIAL_Z      0x0C0u
#define CQ_BANK_TIME_X         0x140u
#define CQ_BANK_TIME_Z         0x180u
#define CQ_BANK_DEAD_STAB_X    0x1C0u
#define CQ_BANK_DEAD_STAB_Z    0x1E0u
#define CQ_BANK_DEAD_QUBIT     0x200u
#define CQ_BANK_CUT_X          0x240u
#define CQ_BANK_CUT_Z          0x280u
#define CQ_BANK_VALID_ACT_X    0x2C0u
#define CQ_BANK_VALID_ACT_Z    0x2E0u
#define CQ_BANK_VALID_PREP_X   0x300u
#define CQ_BANK_VALID_PREP_Z   0x320u

// Geometry word
#define CQ_GEOMETRY_DISTANCE_SHIFT  0
#define CQ_GEOMETRY_DISTANCE_MASK   0x0000001Fu
#define CQ_GEOMETRY_WINDOW_SHIFT    8
#define CQ_GEOMETRY_WINDOW_MASK     0x00001F00u

// Array packing
#define CQ_CLASS_BITS            2u
#define CQ_CLASS_PER_WORD        16u
#define CQ_FLAG_PER_WORD         32u

// -----------------------------------------------------------------------------
// Record header
// -----------------------------------------------------------------------------
#define CQ_RECORD_ROUND_SHIFT    0
#define CQ_RECORD_ROUND_MASK     0x00000000FFFFFFFFull
#define CQ_RECORD_EPOCH_SHIFT    32
#define CQ_RECORD_EPOCH_MASK     0x000000FF00000000ull
#define CQ_RECORD_STATUS_SHIFT   40
#define CQ_RECORD_STATUS_MASK    0x0000FF0000000000ull
#define CQ_RECORD_LOGICAL_X_BIT  48
#define CQ_RECORD_LOGICAL_Z_BIT  49
#define CQ_RECORD_HEADER_BITS    50u

// Status byte bits
#define CQ_STATUS_GAP_BIT         0
#define CQ_STATUS_DISCARD_BIT     1
#define CQ_STATUS_HOLE_BIT        2
#define CQ_STATUS_SPAN_BIT        3
#define CQ_STATUS_TRANSITION_BIT  4
#define CQ_STATUS_CLOSURE_BIT     5
#define CQ_STATUS_FINAL_BIT       6

#define CQ_STATUS_GAP             (1u << CQ_STATUS_GAP_BIT)
#define CQ_STATUS_DISCARD         (1u << CQ_STATUS_DISCARD_BIT)
#define CQ_STATUS_HOLE            (1u << CQ_STATUS_HOLE_BIT)
#define CQ_STATUS_SPAN            (1u << CQ_STATUS_SPAN_BIT)
#define CQ_STATUS_TRANSITION      (1u << CQ_STATUS_TRANSITION_BIT)
#define CQ_STATUS_CLOSURE         (1u << CQ_STATUS_CLOSURE_BIT)
#define CQ_STATUS_FINAL           (1u << CQ_STATUS_FINAL_BIT)

// -----------------------------------------------------------------------------
// Sizes at a build distance
// -----------------------------------------------------------------------------
static inline uint32_t cq_half_max(uint32_t max_distance) {
  return (max_distance - 1u) / 2u;
}

static inline uint32_t cq_stab_max(uint32_t max_distance) {
  return (max_distance * max_distance - 1u) / 2u;
}

static inline uint32_t cq_qubit_max(uint32_t max_distance) {
  return max_distance * max_distance;
}

// Beats of a record at run distance d
static inline uint32_t cq_record_beats(uint32_t distance) {
  return (CQ_RECORD_HEADER_BITS + 2u * distance * distance + 63u) / 64u;
}

// Smallest window accepted at distance d, SUSTAIN_WINDOW_MIN of cq_pkg.
// Zero for a distance that is rejected for its own sake.
static inline uint32_t cq_sustain_window_min(uint32_t distance) {
  switch (distance) {
    case 3:  return 3u;
    case 5:  return 5u;
    case 7:  return 7u;
    case 9:  return 9u;
    case 11: return 11u;
    case 13: return 13u;
    case 15: return 15u;
    case 17: return 17u;
    default: return 0u;
  }
}

// -----------------------------------------------------------------------------
// Array indexing
// -----------------------------------------------------------------------------
// Qubit arrays use the fixed index r*MAX_DISTANCE + c, not the dense record index
static inline uint32_t cq_qubit_index(uint32_t max_distance, uint32_t row, uint32_t col) {
  return row * max_distance + col;
}

// X stabilizer (row, k) with row 0..d, k 0..(d-1)/2-1
static inline uint32_t cq_stab_pos_x(uint32_t max_distance, uint32_t row, uint32_t k) {
  return row * cq_half_max(max_distance) + k;
}

// Z stabilizer (row, k) with row 1..d-1, k 0..(d-1)/2
static inline uint32_t cq_stab_pos_z(uint32_t max_distance, uint32_t row, uint32_t k) {
  return (row - 1u) * (cq_half_max(max_distance) + 1u) + k;
}

static inline uint32_t cq_class_word(uint32_t entry) {
  return entry / CQ_CLASS_PER_WORD;
}

static inline uint32_t cq_class_shift(uint32_t entry) {
  return (entry % CQ_CLASS_PER_WORD) * CQ_CLASS_BITS;
}

static inline uint32_t cq_flag_word(uint32_t entry) {
  return entry / CQ_FLAG_PER_WORD;
}

static inline uint32_t cq_flag_shift(uint32_t entry) {
  return entry % CQ_FLAG_PER_WORD;
}

static inline uint32_t cq_class_words(uint32_t entries) {
  return (entries + CQ_CLASS_PER_WORD - 1u) / CQ_CLASS_PER_WORD;
}

static inline uint32_t cq_flag_words(uint32_t entries) {
  return (entries + CQ_FLAG_PER_WORD - 1u) / CQ_FLAG_PER_WORD;
}

// Byte address of the word holding an entry, from a window base and field offset
static inline uint32_t cq_class_addr(uint32_t base, uint32_t field, uint32_t entry) {
  return base + field + 4u * cq_class_word(entry);
}

static inline uint32_t cq_flag_addr(uint32_t base, uint32_t field, uint32_t entry) {
  return base + field + 4u * cq_flag_word(entry);
}

#ifdef __cplusplus
}
#endif

#endif  // CQ_REGS_H
