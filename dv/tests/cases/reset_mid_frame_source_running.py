def build(s):
    width, height = 64, 32
    s.program(width, height)
    frames = s.moving_frames(5, height, width, [(0, 2)], noise=20)
    s.frame(frames[0])
    s.frame(frames[1])
    s.frame(frames[2], stop=(12, 0))
    s.reset(5)
    s.program(width, height)
    # the source carries on with rows 12 and up of its frame, without tuser
    s.frame(frames[2][12:], tuser=False)
    s.frame(frames[3])
    s.drain()
    s.check_results()
    s.frame(frames[4])
    s.drain()
    s.check_results()
