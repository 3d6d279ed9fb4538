def build(s):
    s.plusargs.update({"sink_stall_pct": 10})
    for width, height in [(64, 16), (96, 24), (64, 16)]:
        s.program(width, height)
        frames = s.moving_frames(2, height, width, [(2, -2)], noise=20, seed="%dx%d" % (width, height))
        for image in frames:
            s.frame(image)
        s.drain()
        s.check_results()
