def build(s):
    # Start beats accepted into empty buffers with a context free: the later one joins when it
    # comes PAIR_WINDOW + 3 clocks after the earlier one. LG late, then HG late.
    width, height = 256, 8
    window = 100
    s.program(width, height)
    s.pair_window(window)
    pairs = s.captures(4, height, width, steps=[(0, 2), (0, -2)])
    for skew, (hg, lg) in zip((window + 3, -(window + 3)), pairs[:2]):
        s.pair(hg, lg, skew=skew)
        s.drain()
        s.check_results()
    s.pair(*pairs[2])
    s.drain()
    s.check_results()
