#ifndef STN_LTM_REGS_H
#define STN_LTM_REGS_H

/* Register offsets (bytes) */
#define STN_LTM_ID              0x000u
#define STN_LTM_GEOMETRY        0x008u
#define STN_LTM_LUMA_TOP        0x00Cu
#define STN_LTM_LUMA_BOTTOM     0x010u
#define STN_LTM_GAIN_LIMIT      0x014u
#define STN_LTM_IRQ_STATUS      0x030u
#define STN_LTM_IRQ_ENABLE      0x034u
#define STN_LTM_ERR_STATUS      0x038u
#define STN_LTM_STATUS          0x03Cu
#define STN_LTM_FRAME_COUNT     0x040u
#define STN_LTM_FRAME_STATUS    0x044u
#define STN_LTM_STAT_LIMITED    0x048u
#define STN_LTM_STAT_CLAMPED    0x04Cu
#define STN_LTM_STAT_FLAGGED    0x050u
#define STN_LTM_HIST(k)         (0x080u + 4u * (unsigned)(k))
#define STN_LTM_TONE(k)         (0x100u + 4u * (unsigned)(k))
#define STN_LTM_DETAIL0(k)      (0x200u + 4u * (unsigned)(k))
#define STN_LTM_DETAIL1(k)      (0x280u + 4u * (unsigned)(k))
#define STN_LTM_DETAIL2(k)      (0x300u + 4u * (unsigned)(k))

/* Table sizes */
#define STN_LTM_HIST_COUNT      32u
#define STN_LTM_TONE_COUNT      33u
#define STN_LTM_DETAIL_COUNT    17u

/* Reset values (every register not listed resets to zero) */
#define STN_LTM_ID_VALUE            0x534E4C01u
#define STN_LTM_LUMA_RESET          0x00400040u
#define STN_LTM_GAIN_LIMIT_RESET    0x7FFF8000u

/* GEOMETRY */
#define STN_LTM_GEOMETRY_WIDTH_SHIFT    0u
#define STN_LTM_GEOMETRY_WIDTH_MASK     (0x3FFFu << STN_LTM_GEOMETRY_WIDTH_SHIFT)
#define STN_LTM_GEOMETRY_HEIGHT_SHIFT   16u
#define STN_LTM_GEOMETRY_HEIGHT_MASK    (0x1FFFu << STN_LTM_GEOMETRY_HEIGHT_SHIFT)
#define STN_LTM_GEOMETRY_VALUE(w, h)                                                        \
    ((((unsigned)(w) << STN_LTM_GEOMETRY_WIDTH_SHIFT) & STN_LTM_GEOMETRY_WIDTH_MASK) |  \
     (((unsigned)(h) << STN_LTM_GEOMETRY_HEIGHT_SHIFT) & STN_LTM_GEOMETRY_HEIGHT_MASK))
#define STN_LTM_MIN_WIDTH       64u
#define STN_LTM_MIN_HEIGHT      64u

/* LUMA_TOP (W00, W01) and LUMA_BOTTOM (W10, W11), units of 1/256 */
#define STN_LTM_LUMA_LEFT_SHIFT     0u
#define STN_LTM_LUMA_RIGHT_SHIFT    16u
#define STN_LTM_LUMA_WEIGHT_MASK    0x1FFu
#define STN_LTM_LUMA_ONE            256u
#define STN_LTM_LUMA_VALUE(left, right)                                                     \
    ((((unsigned)(left) & STN_LTM_LUMA_WEIGHT_MASK) << STN_LTM_LUMA_LEFT_SHIFT) |          \
     (((unsigned)(right) & STN_LTM_LUMA_WEIGHT_MASK) << STN_LTM_LUMA_RIGHT_SHIFT))

/* GAIN_LIMIT, signed stops with 12 fraction bits */
#define STN_LTM_GAIN_MIN_SHIFT      0u
#define STN_LTM_GAIN_MAX_SHIFT      16u
#define STN_LTM_GAIN_MASK           0xFFFFu
#define STN_LTM_STOP                4096
#define STN_LTM_GAIN_LIMIT_VALUE(min, max)                                                  \
    ((((unsigned)(min) & STN_LTM_GAIN_MASK) << STN_LTM_GAIN_MIN_SHIFT) |                    \
     (((unsigned)(max) & STN_LTM_GAIN_MASK) << STN_LTM_GAIN_MAX_SHIFT))

/* TONE knots: signed 18 bits, knot k at G3 = k/2 stops */
#define STN_LTM_TONE_MASK       0x3FFFFu
#define STN_LTM_TONE_STEP       2048
/* DETAIL knots: unsigned 16 bits, knot k at |L| = k/4 stops */
#define STN_LTM_DETAIL_MASK     0xFFFFu
#define STN_LTM_DETAIL_STEP     1024u

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define STN_LTM_IRQ_FRAME_DONE  (1u << 0)
#define STN_LTM_IRQ_ERROR       (1u << 1)

/* ERR_STATUS (sticky, write one to clear) and FRAME_STATUS */
#define STN_LTM_ERR_SHORT_LINE  (1u << 0)
#define STN_LTM_ERR_LONG_LINE   (1u << 1)
#define STN_LTM_ERR_MISSING_SOF (1u << 2)
#define STN_LTM_ERR_EARLY_SOF   (1u << 3)
#define STN_LTM_ERR_CONFIG      (1u << 6)
#define STN_LTM_ERR_MASK        0x4Fu
#define STN_LTM_FST_MASK        0x0Fu

/* STATUS */
#define STN_LTM_STATUS_OPEN_SHIFT   0u
#define STN_LTM_STATUS_OPEN_MASK    (0x3u << STN_LTM_STATUS_OPEN_SHIFT)
#define STN_LTM_STATUS_IN_FRAME     (1u << 2)

#endif /* STN_LTM_REGS_H */
