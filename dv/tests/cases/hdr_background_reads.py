def build(s):
    # Status and statistics reads every 4 to 40 clocks while pairs run back to back at full
    # rate, checked for the invariants only
    width, height = 96, 8
    s.program(width, height)
    pairs = s.captures(8, height, width, steps=[(0, 2), (2, 0)])
    s.background_reads(4, 40)
    s.frames(pairs, skew=3)
    s.drain()
    s.stop_background_reads()
    s.check_results()
