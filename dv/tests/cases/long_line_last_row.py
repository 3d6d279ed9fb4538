def build(s):
    width, height = 64, 24
    s.program(width, height)
    frames = s.moving_frames(4, height, width, [(0, -2)], noise=20)
    s.frame(frames[0])
    # the last row runs on without tlast and the next tuser ends the discard
    s.frame(frames[1], long={height - 1: (3, False)})
    s.frame(frames[2])
    s.drain()
    s.check_results()
    s.frame(frames[3])
    s.drain()
    s.check_results()
