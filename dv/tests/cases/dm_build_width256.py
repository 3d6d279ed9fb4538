def build(s):
    s.build["MAX_WIDTH"] = 256
    s.build["MAX_HEIGHT"] = 256
    s.plusargs.update({"sink_stall_pct": 10})
    width, height = 256, 16
    s.program(width, height, phase=1)
    for image in s.color_frames(2, height, width, phase=1, steps=[(2, 0)]):
        s.frame(image)
    s.drain()
    s.check_results()
    # one pixel wider than the build is illegal
    s.geometry(260, 16)
    s.frame(s.color_frames(1, 2, 260, seed="too wide")[0])
    s.geometry(64, 16)
    s.frame(s.color_frames(1, 16, 64, phase=1, seed="after")[0])
    s.drain()
    s.check_results()
