def build(s):
    s.build["PIXELS_PER_CLOCK"] = 2
    s.plusargs.update({"sink_stall_pct": 20})
    width, height = 68, 16
    s.program(width, height)
    pairs = s.captures(3, height, width, steps=[(0, 2), (2, 0)])
    s.frames(pairs, skew=s.rows(1))
    s.drain()
    s.check_results()
    # the smallest frame, whose rows are shorter than the motion latency at two pixels per clock
    s.program(16, 8)
    s.frames(s.captures(3, 8, 16, seed="smallest"), skew=-3)
    s.drain()
    s.check_results()
