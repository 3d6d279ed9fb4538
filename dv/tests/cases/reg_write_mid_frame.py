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

    hooks = {1: {5: new_luts}, 2: {0: spatial_off, 12: lambda: s.check(m.REG_CTRL)}, 3: {23: back_on}}
    for index, image in enumerate(frames):
        s.frame(image, hooks=hooks.get(index, {}))
    s.drain()
    s.check_results()
