def build(s):
    width, height = 64, 24
    s.program(width, height)
    frames = s.moving_frames(4, height, width, [(0, 2)], noise=20)
    s.frame(frames[0])
    s.drain()
    s.frame(frames[1], tuser=False)
    s.drain()
    s.check_results()
    for image in frames[2:]:
        s.frame(image)
        s.drain()
        s.check_results()
