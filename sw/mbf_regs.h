/* ============================================================================
 * mbf_regs.h : Mindanao-BF register and table map
 * ============================================================================ */

#ifndef MBF_REGS_H
#define MBF_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Block size
 * ------------------------------------------------------------------------- */
#define MBF_NUM_CHANNELS         64u
#define MBF_NUM_BEAMS            4u
#define MBF_NUM_ELEMENTS         192u
#define MBF_NUM_TABLES           4u
#define MBF_LINE_ENTRIES         256u
#define MBF_APOD_ENTRIES         128u
#define MBF_FIR_TAPS             32u
#define MBF_GAIN_ENTRIES         64u
#define MBF_NCO_PROFILES         4u
#define MBF_NCO_SEGMENTS         8u

/* ----------------------------------------------------------------------------
 * Control and status registers (byte offsets)
 * ------------------------------------------------------------------------- */
#define MBF_REG_ID               0x00000u
#define MBF_REG_FEATURES         0x00004u
#define MBF_REG_CTRL             0x00008u
#define MBF_REG_STATUS           0x0000Cu
#define MBF_REG_EVENTS           0x00010u
#define MBF_REG_IRQ_ENABLE       0x00014u
#define MBF_REG_IRQ_PENDING      0x00018u
#define MBF_REG_SWAP             0x00020u
#define MBF_REG_BANKS            0x00024u
#define MBF_REG_FRAME_LEN        0x00028u
#define MBF_REG_WALK_POS         0x0002Cu
#define MBF_REG_COND             0x00030u
#define MBF_REG_RING_BASE        0x00040u
#define MBF_REG_SLOT_STRIDE      0x00044u
#define MBF_REG_SLOT_COUNT       0x00048u
#define MBF_REG_DESC_BASE        0x0004Cu
#define MBF_REG_LINE_COUNT       0x00050u
#define MBF_REG_DROP_COUNT       0x00054u
#define MBF_REG_SAMPLE_COUNT     0x00058u
#define MBF_REG_DEAD_LO          0x00060u
#define MBF_REG_DEAD_HI          0x00064u
#define MBF_REG_LANE_MAP(w)      (0x00100u + 4u * (uint32_t)(w))  /* w = 0..15 */

#define MBF_ID_VALUE             0x4D424601u

/* FEATURES */
#define MBF_FEATURES_CHANNELS(v)     ((v) & 0xFFu)
#define MBF_FEATURES_ELEMENTS(v)     (((v) >> 8) & 0xFFu)
#define MBF_FEATURES_BEAMS(v)        (((v) >> 16) & 0xFu)
#define MBF_FEATURES_HAS_COMPOUND    (1u << 24)
#define MBF_FEATURES_HAS_TAP         (1u << 25)
#define MBF_FEATURES_HAS_WAVE_TX     (1u << 26)

/* CTRL */
#define MBF_CTRL_ENABLE              (1u << 0)

/* STATUS */
#define MBF_STATUS_QUEUE_COUNT(v)    ((v) & 0x7u)
#define MBF_STATUS_TAGS_BUSY(v)      (((v) >> 4) & 0x1Fu)

/* EVENTS, IRQ_ENABLE, IRQ_PENDING: drop cause n sets bit n */
#define MBF_EV_LINE_DONE             (1u << 0)
#define MBF_EV_DROP_SEQUENCE         (1u << 1)
#define MBF_EV_DROP_BUSY             (1u << 2)
#define MBF_EV_DROP_CONFIG           (1u << 3)
#define MBF_EV_DROP_OVERRUN          (1u << 4)
#define MBF_EV_DROP_WINDOW           (1u << 5)
#define MBF_EV_DROP_DELAY            (1u << 6)
#define MBF_EV_DROP_ADC              (1u << 7)
#define MBF_EV_DROP_OVERFLOW         (1u << 8)
#define MBF_EV_DROP_AXI              (1u << 9)
#define MBF_EV_DROP_COMPOUND         (1u << 10)
#define MBF_EV_DESC_ERROR            (1u << 11)
#define MBF_EV_EARLY_TRIGGER         (1u << 12)
#define MBF_EV_TRIGGER_LOST          (1u << 13)
#define MBF_EV_OVERRANGE             (1u << 14)
#define MBF_EV_FILTER_SATURATED      (1u << 15)
#define MBF_EV_COMPOUND_SATURATED    (1u << 16)
#define MBF_EV_SWAP_DONE             (1u << 17)
#define MBF_EV_RESTART_SKIPPED       (1u << 18)
#define MBF_EV_ALL                   0x0007FFFFu

/* Table numbers, used by SWAP and BANKS */
#define MBF_TABLE_LINE               0u
#define MBF_TABLE_GEOM               1u
#define MBF_TABLE_APOD               2u
#define MBF_TABLE_FILT               3u

/* SWAP: write requests, read pending */
#define MBF_SWAP_AT_LINE(t)          (1u << (t))
#define MBF_SWAP_AT_FRAME(t)         (1u << (4u + (t)))
#define MBF_SWAP_PENDING(v, t)       (((v) >> (t)) & 1u)

/* BANKS */
#define MBF_BANKS_ACTIVE(v, t)       (((v) >> (t)) & 1u)
#define MBF_BANKS_IN_USE(v, t, b)    (((v) >> (8u + 4u * (b) + (t))) & 1u)

/* FRAME_LEN, WALK_POS, COND, ring settings */
#define MBF_FRAME_LEN_MAX            256u
#define MBF_COND_HP_SHIFT(s)         ((uint32_t)(s) & 0xFu)
#define MBF_COND_HP_BYPASS           (1u << 8)
#define MBF_RING_BASE_ALIGN          256u
#define MBF_SLOT_STRIDE_ALIGN        256u
#define MBF_DESC_BASE_ALIGN          16u

/* LANE_MAP: byte j of word w holds the lane that feeds channel 4w + j */
#define MBF_LANE_MAP_SHIFT(c)        (8u * ((c) & 3u))
#define MBF_LANE_MAP_MASK            0x3Fu

/* ----------------------------------------------------------------------------
 * Tables (byte addresses), bank b = 0 or 1
 * ------------------------------------------------------------------------- */
#define MBF_LINE_BASE(b)             (0x10000u + 0x8000u * (uint32_t)(b))
#define MBF_LINE_ENTRY(b, i)         (MBF_LINE_BASE(b) + 128u * (uint32_t)(i))
#define MBF_LINE_WORD_LO(b, i, w)    (MBF_LINE_ENTRY(b, i) + 8u * (uint32_t)(w))
#define MBF_LINE_WORD_HI(b, i, w)    (MBF_LINE_WORD_LO(b, i, w) + 4u)

#define MBF_GEOM_BASE(b)             (0x20000u + 0x1000u * (uint32_t)(b))
#define MBF_GEOM_SCALE(b)            (MBF_GEOM_BASE(b))
#define MBF_GEOM_ELEMENT(b, e)       (MBF_GEOM_BASE(b) + 0x10u + 16u * (uint32_t)(e))
#define MBF_GEOM_X(b, e)             (MBF_GEOM_ELEMENT(b, e) + 0x0u)
#define MBF_GEOM_Z(b, e)             (MBF_GEOM_ELEMENT(b, e) + 0x4u)
#define MBF_GEOM_NORMAL(b, e)        (MBF_GEOM_ELEMENT(b, e) + 0x8u)
#define MBF_GEOM_DEAD(b, e)          (MBF_GEOM_ELEMENT(b, e) + 0xCu)
#define MBF_GEOM_NORMAL_VALUE(cos_q14, sin_q14) \
  ((((uint32_t)(uint16_t)(cos_q14)) << 16) | (uint32_t)(uint16_t)(sin_q14))

#define MBF_APOD_BASE(b)             (0x22000u + 0x200u * (uint32_t)(b))
#define MBF_APOD_WEIGHT(b, i)        (MBF_APOD_BASE(b) + 4u * (uint32_t)(i))

#define MBF_FILT_BASE(b)             (0x24000u + 0x800u * (uint32_t)(b))
#define MBF_FILT_FIR(b, k)           (MBF_FILT_BASE(b) + 4u * (uint32_t)(k))
#define MBF_FILT_GAIN(b, i)          (MBF_FILT_BASE(b) + 0x080u + 4u * (uint32_t)(i))
#define MBF_FILT_GAIN_SHIFT(b)       (MBF_FILT_BASE(b) + 0x180u)
#define MBF_FILT_NCO(b, p, s)        (MBF_FILT_BASE(b) + 0x200u + 0x80u * (uint32_t)(p) \
                                      + 0x10u * (uint32_t)(s))
#define MBF_FILT_NCO_START(b, p, s)  (MBF_FILT_NCO(b, p, s) + 0x0u)
#define MBF_FILT_NCO_FREQ(b, p, s)   (MBF_FILT_NCO(b, p, s) + 0x4u)
#define MBF_FILT_NCO_SLOPE(b, p, s)  (MBF_FILT_NCO(b, p, s) + 0x8u)

/* ----------------------------------------------------------------------------
 * Line-table entry, 16 words of 64 bits: field (word, lsb, width)
 * ------------------------------------------------------------------------- */
#define MBF_LE_VALID                 0, 0, 1
#define MBF_LE_TX_DESC               0, 1, 8
#define MBF_LE_TX_MODEL              0, 9, 2
#define MBF_LE_BEAMS_MINUS_ONE       0, 11, 2
#define MBF_LE_DECIM_MINUS_ONE       0, 13, 4
#define MBF_LE_OUT_MODE              0, 17, 1
#define MBF_LE_COMP_MEMBERS_M1       0, 18, 4
#define MBF_LE_COMP_MEMBER           0, 22, 4
#define MBF_LE_COMP_WEIGHT           0, 26, 8
#define MBF_LE_LENGTH                0, 34, 16
#define MBF_LE_DEPTH_STEP            0, 50, 14
#define MBF_LE_START_SAMPLE          1, 0, 16
#define MBF_LE_APERTURE_START        1, 16, 8
#define MBF_LE_F_NUMBER              1, 24, 8
#define MBF_LE_ACCEPT_COS            1, 32, 12
#define MBF_LE_TAP_CHANNEL(t)        2, (8 * (t)), 6
#define MBF_LE_TX_OFFSET             2, 32, 24
#define MBF_LE_TX_DIR_SIN            3, 0, 25
#define MBF_LE_TX_DIR_COS            3, 32, 25
#define MBF_LE_TX_SOURCE_X           4, 0, 24
#define MBF_LE_TX_SOURCE_Z           4, 32, 24
#define MBF_LE_BEAM_ORIGIN_X(b)      (5 + 2 * (b)), 0, 24
#define MBF_LE_BEAM_NCO_PROFILE(b)   (5 + 2 * (b)), 24, 2
#define MBF_LE_BEAM_ORIGIN_Z(b)      (5 + 2 * (b)), 32, 24
#define MBF_LE_BEAM_DIR_SIN(b)       (6 + 2 * (b)), 0, 25
#define MBF_LE_BEAM_DIR_COS(b)       (6 + 2 * (b)), 32, 25

#define MBF_TX_FOCUSED               0u
#define MBF_TX_PLANE                 1u
#define MBF_TX_DIVERGING             2u
#define MBF_OUT_BEAM                 0u
#define MBF_OUT_TAP                  1u
#define MBF_DEPTH_STEP_HALF          0x2000u

/* Inserts a field given as (word, lsb, width) into an entry of 16 words */
#define MBF_LE_SET(words, field, value) mbf_le_set((words), field, (uint64_t)(value))

static inline void mbf_le_set(uint64_t words[16], unsigned word, unsigned lsb, unsigned width,
                              uint64_t value)
{
  uint64_t mask = ((width < 64u) ? ((1ull << width) - 1u) : ~0ull) << lsb;
  words[word] = (words[word] & ~mask) | ((value << lsb) & mask);
}

#endif /* MBF_REGS_H */
