import stn_model as m
from scenario import motion_knots


def build(s):
    # a slow sink keeps two frames open, so every first beat waits for a context
    s.plusargs.update({"sink_stall_pct": 70})
    width, height = 64, 16
    s.program(width, height)
    frames = s.moving_frames(6, height, width, [(0, 2), (2, 0)], noise=20)
    s.frame(frames[0])
    s.frame(frames[1])
    s.write(m.REG_CTRL, m.CTRL_SPATIAL_EN | m.CTRL_TEMPORAL_EN | m.CTRL_SCENE_CUT)
    s.frame(frames[2])
    s.write(m.REG_MOTION, 4)
    s.write(m.REG_ZERO_BIAS, 0)
    s.frame(frames[3])
    for index, value in enumerate(motion_knots(peak=250, span=3)):
        s.write(m.REG_MOTION_BASE + 4 * index, value)
    s.write(m.REG_CTRL, m.CTRL_TEMPORAL_EN | m.CTRL_FORCE_ZERO_MV)
    s.frame(frames[4])
    s.write(m.REG_CTRL, m.CTRL_SPATIAL_EN | m.CTRL_TEMPORAL_EN)
    s.frame(frames[5])
    s.drain()
    s.check_results()
