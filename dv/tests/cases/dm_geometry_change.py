def build(s):
    # the geometry changes between frames with no draining in between
    s.plusargs.update({"sink_stall_pct": 10})
    s.program(64, 16)
    for width, height in [(64, 16), (96, 24), (16, 8), (64, 16), (128, 12)]:
        s.geometry(width, height)
        for image in s.color_frames(2, height, width, seed="%dx%d" % (width, height)):
            s.frame(image)
    s.drain()
    s.check_results()
