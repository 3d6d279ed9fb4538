def build(s):
    # LG trails HG by 112 clocks, 1.75 rows, in every frame with a window of 64 clocks. Every
    # pair is HG alone with LG padded, every LG frame is a discarded late partner, and the
    # streams never hang or drift. HG never runs two rows ahead of LG's padding, so it is
    # never held and the skew stays put.
    width, height = 256, 8
    s.program(width, height)
    s.pair_window(64)
    pairs = s.captures(6, height, width, steps=[(0, 2), (0, -2)])
    s.frames(pairs, skew=112)
    s.drain()
    s.check_results()
