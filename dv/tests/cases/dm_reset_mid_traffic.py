import stn_dm_model as dm


def build(s):
    s.plusargs.update({"sink_stall_pct": 20})
    width, height = 64, 24
    s.program(width, height)
    frames = s.color_frames(8, height, width, steps=[(0, 2), (2, 0)])
    s.frame(frames[0])
    s.frame(frames[1])
    s.frame(frames[2], stop=(14, 5))

    # The source keeps presenting its next beat through the reset, and reads land in the first
    # cycles after it. That beat meets the reset geometry, so the rest of the cut frame is
    # dropped up to the next tuser.
    s.reset(3, source_running=True)
    s.check(dm.REG_ID)
    s.check(dm.REG_GEOMETRY)
    s.check(dm.REG_FRAME_COUNT)
    s.frame(frames[2][15:], tuser=False)
    s.program(width, height)
    s.frame(frames[3])
    s.frame(frames[4], stop=(3, 0))

    s.reset(2, source_running=True)
    s.check(dm.REG_THRESHOLD)
    s.frame(frames[4][3:], tuser=False)
    s.program(width, height)
    for image in frames[5:8]:
        s.frame(image)
    s.drain()
    s.check_results()
