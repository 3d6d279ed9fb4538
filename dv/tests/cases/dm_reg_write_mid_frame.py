import stn_dm_model as dm
from dm_scenario import chroma_noise_knots, chroma_range_knots, chroma_spatial_weights


def build(s):
    width, height = 64, 16
    s.program(width, height)
    frames = s.color_frames(6, height, width, steps=[(0, 2), (-2, 0)])

    def new_filter():
        s.program_luts({"csw": chroma_spatial_weights(2.0), "cnoise": chroma_noise_knots(scale=2.0),
                        "crange": chroma_range_knots(3.0)})
        s.write(dm.REG_THRESHOLD, 200)
        s.check(dm.REG_CRANGE_BASE + 8)

    def chroma_off():
        s.write(dm.REG_CTRL, 0)
        s.write(dm.REG_BAYER, 3)
        s.check(dm.REG_CTRL)

    def odd_accesses():
        # unmapped addresses read as zero, read-only registers ignore writes
        for addr in (0x01C, 0x02C, 0x054, 0x0FC, 0x144, 0x1C0, 0xFFC):
            s.check(addr)
        s.write(dm.REG_FRAME_COUNT, 0x55)
        s.write(dm.REG_ID, 0)
        s.write(dm.REG_STAT_GREEN_H, 7)
        s.check(dm.REG_ID)
        s.write(dm.REG_IRQ_ENABLE, 0x3)
        s.check(dm.REG_IRQ_ENABLE)
        s.write(dm.REG_IRQ_ENABLE, 0)

    # writes inside frames change only the next frame
    hooks = {0: {3: odd_accesses}, 1: {5: new_filter}, 2: {1: chroma_off, 12: lambda: s.check(dm.REG_BAYER)}}
    for index, image in enumerate(frames[:3]):
        s.frame(image, hooks=hooks.get(index, {}))
    s.drain()
    s.check_results()

    # Writes around the snapshot of a frame start: two clocks before the first beat is presented
    # (taken), four after (not taken) and one in the cycle of the copy, which may go either way.
    # The testbench needs three clocks from one access to the next.
    s.write(dm.REG_CTRL, dm.CTRL_CHROMA_EN)
    s.write_at("present", -2, dm.REG_THRESHOLD, 0)
    s.write_at("present", 1, dm.REG_CTRL, 0)
    s.write_at("present", 4, dm.REG_BAYER, 0)
    s.frame(frames[3])
    s.frame(frames[4])
    s.frame(frames[5])
    s.drain()
    s.check_results()
