def build(s):
    # HG runs exactly two rows ahead of LG, the most the row buffers take without holding HG
    width, height = 64, 16
    s.program(width, height)
    pairs = s.captures(3, height, width, steps=[(0, 2), (2, 0)])
    s.frames(pairs, skew=s.rows(2))
    s.drain()
    s.check_results()
