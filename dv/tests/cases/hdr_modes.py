def build(s):
    # Every MODE value with motion weighting on, then merge with it off, on a moving scene
    # that crosses the knee
    width, height = 48, 16
    s.program(width, height)
    pairs = s.captures(10, height, width, steps=[(0, 2), (2, 0), (0, -2), (-2, 0)])
    settings = [(0, 1), (1, 1), (2, 1), (3, 1), (0, 0)]
    for index, (mode, motion) in enumerate(settings):
        s.set(mode=mode, motion_en=motion)
        s.pair(*pairs[2 * index], skew=5)
        s.pair(*pairs[2 * index + 1], skew=-5)
        s.drain()
        s.check_results()
