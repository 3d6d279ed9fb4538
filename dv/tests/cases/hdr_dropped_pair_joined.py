def build(s):
    # The partner joins a dropped pair inside the window: its frame is dropped with the opener's
    # frame and takes the pair's CONFIG_ERR or RATIO_ERR, nothing is output and the next legal
    # pair is whole. HG opens under an illegal width, LG opens under an illegal R with HG
    # joining late in the window, then both are illegal.
    width, height = 32, 16
    window = 64
    s.program(width, height)
    s.pair_window(window)
    pairs = s.captures(6, height, width, steps=[(0, 2), (0, -2)])
    legal = {"width": width, "ratio": s.cfg["ratio"]}
    cases = (({"width": 12}, 20), ({"ratio": 0x100001}, -60), ({"width": 12, "ratio": 0xFFFF}, 10))
    for index, (bad, skew) in enumerate(cases):
        s.set(**bad)
        s.pair(*pairs[2 * index], skew=skew)
        s.set(**legal)
        s.pair(*pairs[2 * index + 1], skew=3)
        s.drain()
        s.check_results()
        s.clear_status()
