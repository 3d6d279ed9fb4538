def build(s):
    # A lead of three rows is more than the row buffers take: the leading stream is held
    # until the other catches up, nothing is lost and the pairs are whole, in both directions
    width, height = 64, 16
    s.program(width, height)
    pairs = s.captures(4, height, width, steps=[(0, 2), (2, 0)])
    s.frames(pairs[:2], skew=s.rows(3))
    s.drain()
    s.check_results()
    s.frames(pairs[2:], skew=-s.rows(3))
    s.drain()
    s.check_results()
