def build(s):
    # The smallest frame, 16 x 8, twelve pairs back to back with no blanking: rows of four
    # beats are shorter than the motion latency, and a third pair's start waits for a context
    width, height = 16, 8
    s.program(width, height)
    pairs = s.captures(12, height, width, steps=[(0, 2), (2, 0), (0, -2)])
    s.frames(pairs)
    s.drain()
    s.check_results()
    s.frames(pairs[:4], skew=3)
    s.drain()
    s.check_results()
