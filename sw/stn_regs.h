#ifndef STN_REGS_H
#define STN_REGS_H

/* Register offsets (bytes) */
#define STN_ID                  0x000u
#define STN_CTRL                0x004u
#define STN_GEOMETRY            0x008u
#define STN_BAYER               0x00Cu
#define STN_MOTION              0x010u
#define STN_ZERO_BIAS           0x014u
#define STN_REF_BASE0_LO        0x018u
#define STN_REF_BASE0_HI        0x01Cu
#define STN_REF_BASE1_LO        0x020u
#define STN_REF_BASE1_HI        0x024u
#define STN_IRQ_STATUS          0x030u
#define STN_IRQ_ENABLE          0x034u
#define STN_ERR_STATUS          0x038u
#define STN_STATUS              0x03Cu
#define STN_FRAME_COUNT         0x040u
#define STN_FRAME_STATUS        0x044u
#define STN_STAT_FALLBACK       0x048u
#define STN_STAT_SAD_COUNT      0x04Cu
#define STN_STAT_SAD_SUM_LO     0x050u
#define STN_STAT_SAD_SUM_HI     0x054u
#define STN_STAT_SAD_MEAN       0x058u
#define STN_SPATIAL_W(i)        (0x100u + 4u * (unsigned)(i))
#define STN_NOISE(k)            (0x180u + 4u * (unsigned)(k))
#define STN_RANGE(k)            (0x200u + 4u * (unsigned)(k))
#define STN_MOTION_LUT(k)       (0x280u + 4u * (unsigned)(k))

/* Table sizes */
#define STN_SPATIAL_W_COUNT     25u
#define STN_NOISE_COUNT         17u
#define STN_RANGE_COUNT         17u
#define STN_MOTION_LUT_COUNT    16u

/* Tap (dy, dx), both even in -4..4, to its SPATIAL_W index */
#define STN_SPATIAL_TAP(dy, dx) (5 * ((dy) / 2 + 2) + ((dx) / 2 + 2))

/* Reset values */
#define STN_ID_VALUE            0x534E5401u
#define STN_CTRL_RESET          0x00000003u
#define STN_OTHER_RESET         0x00000000u

/* CTRL */
#define STN_CTRL_SPATIAL_EN     (1u << 0)
#define STN_CTRL_TEMPORAL_EN    (1u << 1)
#define STN_CTRL_FORCE_ZERO_MV  (1u << 2)
#define STN_CTRL_SCENE_CUT      (1u << 3)

/* GEOMETRY */
#define STN_GEOMETRY_WIDTH_SHIFT    0u
#define STN_GEOMETRY_WIDTH_MASK     (0x3FFFu << STN_GEOMETRY_WIDTH_SHIFT)
#define STN_GEOMETRY_HEIGHT_SHIFT   16u
#define STN_GEOMETRY_HEIGHT_MASK    (0x1FFFu << STN_GEOMETRY_HEIGHT_SHIFT)
#define STN_GEOMETRY_VALUE(w, h)                                                      \
    ((((unsigned)(w) << STN_GEOMETRY_WIDTH_SHIFT) & STN_GEOMETRY_WIDTH_MASK) |   \
     (((unsigned)(h) << STN_GEOMETRY_HEIGHT_SHIFT) & STN_GEOMETRY_HEIGHT_MASK))
#define STN_MIN_WIDTH           16u
#define STN_MIN_HEIGHT          8u

/* BAYER */
#define STN_BAYER_PHASE_MASK    0x3u
#define STN_BAYER_RGGB          0u
#define STN_BAYER_GRBG          1u
#define STN_BAYER_GBRG          2u
#define STN_BAYER_BGGR          3u

/* MOTION, ZERO_BIAS */
#define STN_MOTION_SHIFT_MASK   0x7u
#define STN_ZERO_BIAS_MASK      0x3FFFFu

/* REF_BASEn: LO holds address bits [31:4], HI bits [ADDR_WIDTH-1:32] */
#define STN_REF_BASE_LO_MASK    0xFFFFFFF0u

/* Table entries */
#define STN_SPATIAL_W_MASK      0xFFu
#define STN_NOISE_MASK          0xFFFu
#define STN_RANGE_MASK          0xFFu
#define STN_MOTION_LUT_MASK     0xFFu

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define STN_IRQ_FRAME_DONE      (1u << 0)
#define STN_IRQ_ERROR           (1u << 1)

/* ERR_STATUS (sticky, write one to clear) and FRAME_STATUS */
#define STN_ERR_SHORT_LINE      (1u << 0)
#define STN_ERR_LONG_LINE       (1u << 1)
#define STN_ERR_MISSING_SOF     (1u << 2)
#define STN_ERR_EARLY_SOF       (1u << 3)
#define STN_ERR_READ            (1u << 4)
#define STN_ERR_WRITE           (1u << 5)
#define STN_ERR_CONFIG          (1u << 6)
#define STN_ERR_MASK            0x7Fu
#define STN_FST_REF_POISONED    (1u << 4)
#define STN_FST_BLENDED         (1u << 8)
#define STN_FST_MASK            0x13Fu

/* STATUS */
#define STN_STATUS_OPEN_SHIFT   0u
#define STN_STATUS_OPEN_MASK    (0x3u << STN_STATUS_OPEN_SHIFT)
#define STN_STATUS_IN_FRAME     (1u << 2)
#define STN_STATUS_READS        (1u << 3)

/* STAT_SAD_SUM_HI */
#define STN_STAT_SAD_SUM_HI_MASK 0xFFu

#endif /* STN_REGS_H */
