import stn_model as m


def build(s):
    width, height = 64, 24
    s.program(width, height)
    frames = iter(s.moving_frames(10, height, width, [(0, 2), (0, -2)], noise=20))
    cut = m.CTRL_SPATIAL_EN | m.CTRL_TEMPORAL_EN | m.CTRL_SCENE_CUT

    s.frame(next(frames))
    s.drain()
    s.check_results()

    # CTRL write completing at edge P + offset, where P is the first presentation of the frame's
    # first beat and the snapshot is copied at P + 1. Offset -1 is in the snapshot, so this frame
    # is cut. Offsets 1 (the copy cycle, where the write beats the self-clear) and 2 miss it, so
    # the next frame is cut. Offset 0 may go either way and comes last, because the two outcomes
    # differ in every later blended frame.
    for offset in (-1, 1, 2, 0):
        s.write_at("present", offset, m.REG_CTRL, cut)
        for _ in range(2):
            s.frame(next(frames))
            s.drain()
            s.check(m.REG_CTRL)
            s.check_results()

    # a cut written ahead of the frame makes both outcomes meet again
    s.write(m.REG_CTRL, cut)
    s.frame(next(frames))
    s.drain()
    s.check(m.REG_CTRL)
    s.check_results()
