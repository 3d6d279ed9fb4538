def build(s):
    # Downstream ready 70% of the clocks: the rings fill and hold both inputs
    s.plusargs.update({"sink_stall_pct": 30, "sink_seed": 7})
    width, height = 64, 16
    s.program(width, height)
    pairs = s.captures(4, height, width, steps=[(0, 2), (2, 0)])
    s.frames(pairs, skew=5)
    s.drain()
    s.check_results()
