def build(s):
    s.build["SEARCH_RANGE"] = 3
    width, height = 64, 48
    s.program(width, height)
    frames = s.moving_frames(4, height, width, [(0, 6), (-6, -2), (4, -6)], noise=20)
    s.frame(frames[0])
    s.frame(frames[1], short={22: 4})
    for image in frames[2:]:
        s.frame(image)
        s.drain()
        s.check_results()
