def build(s):
    # the smallest legal frame, then 16 x 8 frames back to back
    s.program(16, 8)
    for image in s.color_frames(6, 8, 16, steps=[(0, 2), (2, 0)], seed="smallest"):
        s.frame(image)
    s.drain()
    s.check_results()
    s.plusargs.update({"sink_stall_pct": 20})
    for width, height in [(20, 8), (16, 10)]:
        s.geometry(width, height)
        for image in s.color_frames(3, height, width, seed="%dx%d" % (width, height)):
            s.frame(image)
        s.drain()
        s.check_results()
