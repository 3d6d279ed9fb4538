def build(s):
    # Downstream stalls of up to 60 clocks, 40% of the time, long enough to fill the output
    # FIFO and both rings
    s.plusargs.update({"sink_stall_pct": 40, "sink_stall_run": 60, "sink_seed": 11})
    width, height = 64, 16
    s.program(width, height)
    pairs = s.captures(3, height, width, steps=[(0, 2), (0, -2)])
    s.frames(pairs, skew=-4)
    s.drain()
    s.check_results()
