def build(s):
    s.build["PIXELS_PER_CLOCK"] = 2
    s.plusargs.update({"sink_stall_pct": 20})
    width, height = 68, 16
    s.program(width, height, phase=3)
    for image in s.color_frames(3, height, width, phase=3, steps=[(0, 2), (2, -2)]):
        s.frame(image)
    s.drain()
    s.check_results()
    # the smallest frame, whose rows are shorter than a stage latency at two pixels per clock
    s.geometry(16, 8)
    for image in s.color_frames(3, 8, 16, phase=3, seed="smallest"):
        s.frame(image)
    s.drain()
    s.check_results()
