#ifndef STN_DM_REGS_H
#define STN_DM_REGS_H

/* Register offsets (bytes) */
#define STN_DM_ID               0x000u
#define STN_DM_CTRL             0x004u
#define STN_DM_GEOMETRY         0x008u
#define STN_DM_BAYER            0x00Cu
#define STN_DM_THRESHOLD        0x010u
#define STN_DM_CHROMA_SW0       0x014u
#define STN_DM_CHROMA_SW1       0x018u
#define STN_DM_IRQ_STATUS       0x030u
#define STN_DM_IRQ_ENABLE       0x034u
#define STN_DM_ERR_STATUS       0x038u
#define STN_DM_STATUS           0x03Cu
#define STN_DM_FRAME_COUNT      0x040u
#define STN_DM_FRAME_STATUS     0x044u
#define STN_DM_STAT_GREEN_H     0x048u
#define STN_DM_STAT_GREEN_V     0x04Cu
#define STN_DM_STAT_FLAGGED     0x050u
#define STN_DM_CNOISE(k)        (0x100u + 4u * (unsigned)(k))
#define STN_DM_CRANGE(k)        (0x180u + 4u * (unsigned)(k))

/* Table sizes */
#define STN_DM_CNOISE_COUNT     17u
#define STN_DM_CRANGE_COUNT     16u
#define STN_DM_CSW_COUNT        6u

/* Reset values */
#define STN_DM_ID_VALUE         0x534E4401u
#define STN_DM_OTHER_RESET      0x00000000u

/* CTRL */
#define STN_DM_CTRL_CHROMA_EN   (1u << 0)

/* GEOMETRY */
#define STN_DM_GEOMETRY_WIDTH_SHIFT     0u
#define STN_DM_GEOMETRY_WIDTH_MASK      (0x3FFFu << STN_DM_GEOMETRY_WIDTH_SHIFT)
#define STN_DM_GEOMETRY_HEIGHT_SHIFT    16u
#define STN_DM_GEOMETRY_HEIGHT_MASK     (0x1FFFu << STN_DM_GEOMETRY_HEIGHT_SHIFT)
#define STN_DM_GEOMETRY_VALUE(w, h)                                                         \
    ((((unsigned)(w) << STN_DM_GEOMETRY_WIDTH_SHIFT) & STN_DM_GEOMETRY_WIDTH_MASK) |   \
     (((unsigned)(h) << STN_DM_GEOMETRY_HEIGHT_SHIFT) & STN_DM_GEOMETRY_HEIGHT_MASK))
#define STN_DM_MIN_WIDTH        16u
#define STN_DM_MIN_HEIGHT       8u

/* BAYER */
#define STN_DM_BAYER_PHASE_MASK 0x3u
#define STN_DM_BAYER_RGGB       0u
#define STN_DM_BAYER_GRBG       1u
#define STN_DM_BAYER_GBRG       2u
#define STN_DM_BAYER_BGGR       3u

/* THRESHOLD */
#define STN_DM_THRESHOLD_MASK   0x3FFFu

/* CHROMA_SW0 holds classes 0 to 3 and CHROMA_SW1 classes 4 and 5, one byte each */
#define STN_DM_CSW_REG(c)       (STN_DM_CHROMA_SW0 + 4u * ((unsigned)(c) / 4u))
#define STN_DM_CSW_SHIFT(c)     (8u * ((unsigned)(c) % 4u))
#define STN_DM_CSW_MASK         0xFFu

/* Chroma spatial weight class of a tap (dy, dx), both even in -4..4 */
#define STN_DM_ABS(v)           ((v) < 0 ? -(v) : (v))
#define STN_DM_CSW_CLASS(dy, dx)                                                    \
    (STN_DM_ABS(dy) / 2 + STN_DM_ABS(dx) / 2 == 0 ? 0 :                              \
     STN_DM_ABS(dy) / 2 + STN_DM_ABS(dx) / 2 == 1 ? 1 :                              \
     STN_DM_ABS(dy) == 2 && STN_DM_ABS(dx) == 2 ? 2 :                                \
     STN_DM_ABS(dy) / 2 + STN_DM_ABS(dx) / 2 == 2 ? 3 :                              \
     STN_DM_ABS(dy) / 2 + STN_DM_ABS(dx) / 2 == 3 ? 4 : 5)

/* Table entries */
#define STN_DM_CNOISE_MASK      0xFFFu
#define STN_DM_CRANGE_MASK      0xFFu

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define STN_DM_IRQ_FRAME_DONE   (1u << 0)
#define STN_DM_IRQ_ERROR        (1u << 1)

/* ERR_STATUS (sticky, write one to clear) and FRAME_STATUS */
#define STN_DM_ERR_SHORT_LINE   (1u << 0)
#define STN_DM_ERR_LONG_LINE    (1u << 1)
#define STN_DM_ERR_MISSING_SOF  (1u << 2)
#define STN_DM_ERR_EARLY_SOF    (1u << 3)
#define STN_DM_ERR_CONFIG       (1u << 6)
#define STN_DM_ERR_MASK         0x4Fu
#define STN_DM_FST_MASK         0x0Fu

/* STATUS */
#define STN_DM_STATUS_OPEN_SHIFT    0u
#define STN_DM_STATUS_OPEN_MASK     (0x3u << STN_DM_STATUS_OPEN_SHIFT)
#define STN_DM_STATUS_IN_FRAME      (1u << 2)

#endif /* STN_DM_REGS_H */
