def build(s):
    s.build["PIXELS_PER_CLOCK"] = 2
    s.plusargs.update({"sink_stall_pct": 20})
    width, height = 68, 32
    s.program(width, height)
    for image in s.moving_frames(4, height, width, [(0, 2), (2, -2), (-2, 4)], noise=20):
        s.frame(image)
    s.drain()
    s.check_results()
