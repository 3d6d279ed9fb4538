def build(s):
    # Short pairs back to back while downstream is ready half of the time in runs of up to 20
    # clocks: both contexts stay taken, so frame starts wait for a context at their ingress
    s.plusargs.update({"sink_stall_pct": 50, "sink_stall_run": 20, "sink_seed": 5})
    width, height = 64, 8
    s.program(width, height)
    pairs = s.captures(8, height, width, steps=[(0, 2), (2, 0), (0, -2), (-2, 0)])
    s.frames(pairs, skew=2)
    s.drain()
    s.check_results()
