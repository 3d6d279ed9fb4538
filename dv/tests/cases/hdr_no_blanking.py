def build(s):
    # Pairs back to back with no blanking at the full-rate limits, H = 8 and W/P = 24, with
    # the streams in step and then LG one row behind
    width, height = 96, 8
    s.program(width, height)
    pairs = s.captures(12, height, width, steps=[(0, 2), (2, 0), (0, -2)])
    s.frames(pairs[:6])
    s.drain()
    s.check_results()
    s.frames(pairs[6:], skew=s.rows(1))
    s.drain()
    s.check_results()
