def build(s):
    width, height = 64, 32
    s.program(width, height)
    frames = s.moving_frames(4, height, width, [(2, 0)], noise=20)
    s.frame(frames[0])
    s.frame(frames[1], long={7: (2, True), 19: (1, True)})
    s.drain()
    s.check_results()
    for image in frames[2:]:
        s.frame(image)
        s.drain()
        s.check_results()
