import stn_model as m


def build(s):
    width, height = 64, 16
    s.program(width, height)
    frames = s.moving_frames(3, height, width, [(0, 2)], noise=20)
    s.frame(frames[0])
    s.drain()
    s.check_results()

    # search without its statistics
    s.write(m.REG_CTRL, m.CTRL_SPATIAL_EN)
    s.frame(frames[1])
    s.drain()
    s.check_results()

    # forced zero vector, zero-vector SAD counted
    s.write(m.REG_CTRL, m.CTRL_SPATIAL_EN | m.CTRL_TEMPORAL_EN | m.CTRL_FORCE_ZERO_MV)
    s.frame(frames[2])
    s.drain()
    s.check_results()
