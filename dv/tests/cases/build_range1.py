def build(s):
    s.build["SEARCH_RANGE"] = 1
    width, height = 64, 40
    s.program(width, height)
    frames = s.moving_frames(4, height, width, [(0, 2), (-2, -2), (2, 0)], noise=20)
    # the short row shows the poison footprint of the smaller range
    s.frame(frames[0])
    s.frame(frames[1], short={13: 4})
    for image in frames[2:]:
        s.frame(image)
        s.drain()
        s.check_results()
