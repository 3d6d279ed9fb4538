import stn_model as m
from scenario import default_profile, motion_knots, range_knots


def build(s):
    width, height = 64, 24
    s.program(width, height)
    frames = s.moving_frames(5, height, width, [(0, 2), (-2, 0)], noise=24)

    def new_luts():
        profile = default_profile()
        profile["range"] = range_knots(2.5)
        profile["motion"] = motion_knots(peak=224, span=10)
        s.program_luts(profile)
        s.write(m.REG_MOTION, 3)
        s.write(m.REG_ZERO_BIAS, 0)
        s.check(m.REG_ID)
        s.check(m.REG_RANGE_BASE + 4)

    def spatial_off():
        s.write(m.REG_CTRL, m.CTRL_TEMPORAL_EN)
        s.write(m.REG_SPATIAL_BASE + 4 * 12, 17)

    def back_on():
        s.write(m.REG_CTRL, m.CTRL_SPATIAL_EN | m.CTRL_TEMPORAL_EN)
        s.write(m.REG_ZERO_BIAS, 200)

    def odd_accesses():
        # unmapped addresses read as zero, read-only registers ignore writes
        for addr in (0x028, 0x05C, 0x164, 0x1C4, 0x244, 0x2C0, 0xFFC):
            s.check(addr)
        s.write(m.REG_FRAME_COUNT, 0x55)
        s.write(m.REG_ID, 0)
        s.check(m.REG_ID)
        s.write(m.REG_IRQ_ENABLE, 0x3)
        s.check(m.REG_IRQ_ENABLE)

    hooks = {0: {3: odd_accesses}, 1: {5: new_luts},
             2: {1: spatial_off, 12: lambda: s.check(m.REG_CTRL)}, 3: {23: back_on}}
    for index, image in enumerate(frames):
        s.frame(image, hooks=hooks.get(index, {}))
    s.drain()
    s.check_results()
