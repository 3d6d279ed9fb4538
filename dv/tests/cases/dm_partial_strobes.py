import stn_dm_model as dm
from dm_scenario import chroma_noise_knots, chroma_range_knots, chroma_spatial_weights


def build(s):
    # Writes with some byte lanes off must keep the other lanes, in the shadowed registers, the
    # tables and IRQ_ENABLE, and the frame after them must run with the merged values.
    width, height = 48, 16
    s.program(width, height, threshold=0x40)
    frames = s.color_frames(3, 12, 40, steps=[(0, 2), (2, 0)], seed="merged")
    s.frame(s.color_frames(1, height, width)[0])
    s.drain()
    s.check_results()

    # geometry 40 x 12 one lane at a time, the other lanes carry junk
    s.write_lanes(dm.REG_GEOMETRY, 0xFFFF5528, 0x1)
    s.check(dm.REG_GEOMETRY)
    s.write_lanes(dm.REG_GEOMETRY, 0xA50C5555, 0x4)
    s.check(dm.REG_GEOMETRY)
    s.write_lanes(dm.REG_THRESHOLD, 0xFFFF01FF, 0x2)
    s.check(dm.REG_THRESHOLD)
    s.write_lanes(dm.REG_BAYER, 0xFFFFFF02, 0x1)
    s.write_lanes(dm.REG_CTRL, 0x00000000, 0xE)
    s.write_lanes(dm.REG_CTRL, 0x00000000, 0x0)
    s.check(dm.REG_CTRL)

    # chroma weights and tables
    csw = chroma_spatial_weights(1.5)
    s.write_lanes(dm.REG_CHROMA_SW0, (csw[2] << 16) | csw[0] | 0xEE00EE00, 0x5)
    s.write_lanes(dm.REG_CHROMA_SW1, (csw[5] << 8) | 0xEEEE00EE, 0x2)
    s.check(dm.REG_CHROMA_SW0)
    s.check(dm.REG_CHROMA_SW1)
    noise = chroma_noise_knots(scale=3.0)
    for index in range(0, dm.CNOISE_N, 3):
        s.write_lanes(dm.REG_CNOISE_BASE + 4 * index, noise[index] | 0xFFFF0000, 0x1 << (index % 2))
        s.check(dm.REG_CNOISE_BASE + 4 * index)
    spread = chroma_range_knots(4.0)
    for index in range(1, dm.CRANGE_N, 2):
        s.write_lanes(dm.REG_CRANGE_BASE + 4 * index, spread[index] | 0x5A5A5A00, 0x1 if index % 4 == 1 else 0xE)
        s.check(dm.REG_CRANGE_BASE + 4 * index)

    # interrupt enable and a W1C of IRQ_STATUS without the lane of its bits
    s.write_lanes(dm.REG_IRQ_ENABLE, 0x00000303, 0x2)
    s.check(dm.REG_IRQ_ENABLE)
    s.write_lanes(dm.REG_IRQ_ENABLE, 0xFFFFFF01, 0x1)
    s.check(dm.REG_IRQ_ENABLE)
    s.write_lanes(dm.REG_IRQ_STATUS, 0xFFFFFF00, 0xE)
    s.check(dm.REG_IRQ_STATUS)

    s.frame(frames[0])
    s.drain()
    s.check_results()

    s.write_lanes(dm.REG_IRQ_STATUS, 0x00000003, 0x1)
    s.write_lanes(dm.REG_IRQ_ENABLE, 0x00000002, 0x1)
    s.write_lanes(dm.REG_THRESHOLD, 0x00002000, 0x3)
    s.write_lanes(dm.REG_BAYER, 0x00000001, 0x1)
    for image in frames[1:]:
        s.frame(image)
    s.drain()
    s.check_results()
    s.write(dm.REG_IRQ_ENABLE, 0)
