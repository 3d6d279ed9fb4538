def build(s):
    # Both sources pause together for longer than PAIR_WINDOW after every row and between
    # pairs. Neither stream is held while the other runs, so nothing is ended or reported.
    width, height = 32, 8
    s.program(width, height)
    s.pair_window(64)
    pairs = s.captures(3, height, width, steps=[(0, 2), (0, -2)])
    for hg, lg in pairs:
        s.pair(hg, lg, row_gap=100)
        s.idle(1000, "hg")
        s.idle(1000, "lg")
    s.drain()
    s.check_results()
