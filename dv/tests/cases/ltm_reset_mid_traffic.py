from ltm_scenario import REG


def build(s):
    s.plusargs.update({"sink_stall_pct": 20})
    width, height = 64, 64
    s.program(width, height)
    scenes = s.scenes("scene")
    frames = [scenes.hdr_texture(height, width) for _ in range(7)]
    s.frame(frames[0])
    s.frame(frames[1], stop=(40, 5))

    # The source keeps presenting its next beat through the reset, and reads land in the first
    # cycles after it. That beat meets the reset geometry, so the rest of the cut frame is
    # dropped up to the next tuser.
    s.reset(3, source_running=True)
    s.check(REG["ID"])
    s.check(REG["GEOMETRY"])
    s.check(REG["FRAME_COUNT"])
    s.frame(frames[1][41:], tuser=False)
    s.program(width, height)
    s.frame(frames[2])
    s.frame(frames[3], stop=(3, 0))

    s.reset(2, source_running=True)
    s.check(REG["TONE_BASE"])
    s.frame(frames[3][3:], tuser=False)
    s.program(width, height)
    for image in frames[4:]:
        s.frame(image)
    s.drain()
    s.check_results()
