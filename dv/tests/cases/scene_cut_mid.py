import stn_model as m


def build(s):
    width, height = 64, 24
    s.program(width, height)
    frames = s.moving_frames(6, height, width, [(0, 2), (2, 0)], noise=20)
    cut = m.CTRL_SPATIAL_EN | m.CTRL_TEMPORAL_EN | m.CTRL_SCENE_CUT
    for index, image in enumerate(frames):
        hooks = {}
        if index == 2:
            s.write(m.REG_CTRL, cut)
            s.check(m.REG_CTRL)
        if index == 4:
            # written inside frame 4, so it cuts frame 5
            hooks = {10: lambda: (s.write(m.REG_CTRL, cut), s.check(m.REG_CTRL))}
        s.frame(image, hooks=hooks)
        s.drain()
        s.check(m.REG_CTRL)
        s.check_results()
