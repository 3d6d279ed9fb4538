#ifndef STN_HDR_REGS_H
#define STN_HDR_REGS_H

/* Register offsets (bytes) */
#define STN_HDR_ID              0x000u
#define STN_HDR_CTRL            0x004u
#define STN_HDR_GEOMETRY        0x008u
#define STN_HDR_BLACK_HG        0x00Cu
#define STN_HDR_BLACK_LG        0x010u
#define STN_HDR_RATIO           0x014u
#define STN_HDR_CLIP            0x018u
#define STN_HDR_PAIR_WINDOW     0x01Cu
#define STN_HDR_IRQ_STATUS      0x030u
#define STN_HDR_IRQ_ENABLE      0x034u
#define STN_HDR_ERR_STATUS      0x038u
#define STN_HDR_STATUS          0x03Cu
#define STN_HDR_FRAME_COUNT     0x040u
#define STN_HDR_FRAME_STATUS    0x044u
#define STN_HDR_STAT_LOW_WM     0x048u
#define STN_HDR_STAT_SAT        0x04Cu
#define STN_HDR_STAT_FLAGGED    0x050u
#define STN_HDR_SAT(k)          (0x100u + 4u * (unsigned)(k))
#define STN_HDR_NOISE(k)        (0x180u + 4u * (unsigned)(k))
#define STN_HDR_MOTION(k)       (0x200u + 4u * (unsigned)(k))

/* Table sizes */
#define STN_HDR_SAT_COUNT       16u
#define STN_HDR_NOISE_COUNT     17u
#define STN_HDR_MOTION_COUNT    16u

/* Reset values (every register not listed resets to zero) */
#define STN_HDR_ID_VALUE            0x534E4801u
#define STN_HDR_RATIO_RESET         0x00010000u
#define STN_HDR_CLIP_RESET          0x00000F80u
#define STN_HDR_PAIR_WINDOW_RESET   0x00001000u

/* CTRL */
#define STN_HDR_CTRL_MODE_MASK      0x3u
#define STN_HDR_CTRL_MODE_MERGE     0x0u
#define STN_HDR_CTRL_MODE_HG        0x1u
#define STN_HDR_CTRL_MODE_LG        0x2u
#define STN_HDR_CTRL_MOTION_EN      (1u << 2)

/* GEOMETRY */
#define STN_HDR_GEOMETRY_WIDTH_SHIFT    0u
#define STN_HDR_GEOMETRY_WIDTH_MASK     (0x3FFFu << STN_HDR_GEOMETRY_WIDTH_SHIFT)
#define STN_HDR_GEOMETRY_HEIGHT_SHIFT   16u
#define STN_HDR_GEOMETRY_HEIGHT_MASK    (0x1FFFu << STN_HDR_GEOMETRY_HEIGHT_SHIFT)
#define STN_HDR_GEOMETRY_VALUE(w, h)                                                        \
    ((((unsigned)(w) << STN_HDR_GEOMETRY_WIDTH_SHIFT) & STN_HDR_GEOMETRY_WIDTH_MASK) |  \
     (((unsigned)(h) << STN_HDR_GEOMETRY_HEIGHT_SHIFT) & STN_HDR_GEOMETRY_HEIGHT_MASK))
#define STN_HDR_MIN_WIDTH       16u
#define STN_HDR_MIN_HEIGHT      8u

/* BLACK_HG, BLACK_LG and CLIP, in DN */
#define STN_HDR_LEVEL_MASK      0xFFFu

/* RATIO, unsigned with 16 fraction bits */
#define STN_HDR_RATIO_MASK      0x1FFFFFu
#define STN_HDR_RATIO_FRAC      16u
#define STN_HDR_RATIO_MIN       0x00010000u
#define STN_HDR_RATIO_MAX       0x00100000u

/* PAIR_WINDOW, in clocks */
#define STN_HDR_PAIR_WINDOW_MASK    0xFFFFFu

/* Table entries: SAT and MOTION unsigned 1.10 (1024 is one), NOISE unsigned 11.1 */
#define STN_HDR_WEIGHT_MASK     0x7FFu
#define STN_HDR_WEIGHT_ONE      1024u
#define STN_HDR_NOISE_MASK      0xFFFu

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define STN_HDR_IRQ_FRAME_DONE  (1u << 0)
#define STN_HDR_IRQ_ERROR       (1u << 1)

/* ERR_STATUS (sticky, write one to clear) and FRAME_STATUS: one byte per stream */
#define STN_HDR_ERR_HG_SHIFT    0u
#define STN_HDR_ERR_LG_SHIFT    8u
#define STN_HDR_ERR_SHORT_LINE  (1u << 0)
#define STN_HDR_ERR_LONG_LINE   (1u << 1)
#define STN_HDR_ERR_MISSING_SOF (1u << 2)
#define STN_HDR_ERR_EARLY_SOF   (1u << 3)
#define STN_HDR_ERR_PAIR_MISSED (1u << 4)
#define STN_HDR_ERR_SILENT      (1u << 5)
#define STN_HDR_ERR_CONFIG      (1u << 6)
#define STN_HDR_ERR_RATIO       (1u << 7)
#define STN_HDR_ERR_HG(bit)     ((unsigned)(bit) << STN_HDR_ERR_HG_SHIFT)
#define STN_HDR_ERR_LG(bit)     ((unsigned)(bit) << STN_HDR_ERR_LG_SHIFT)
#define STN_HDR_ERR_MASK        0xFFFFu
#define STN_HDR_FST_MASK        0x3F3Fu

/* STATUS */
#define STN_HDR_STATUS_OPEN_SHIFT   0u
#define STN_HDR_STATUS_OPEN_MASK    (0x3u << STN_HDR_STATUS_OPEN_SHIFT)
#define STN_HDR_STATUS_HG_IN_FRAME  (1u << 2)
#define STN_HDR_STATUS_LG_IN_FRAME  (1u << 3)
#define STN_HDR_STATUS_WAITING      (1u << 4)

/* STAT_FLAGGED */
#define STN_HDR_FLAGGED_HG_SHIFT    0u
#define STN_HDR_FLAGGED_LG_SHIFT    16u
#define STN_HDR_FLAGGED_MASK        0x1FFFu

#endif /* STN_HDR_REGS_H */
