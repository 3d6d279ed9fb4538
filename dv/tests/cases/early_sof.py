def build(s):
    width, height = 64, 32
    s.program(width, height)
    frames = s.moving_frames(5, height, width, [(2, 2)], noise=20)
    s.frame(frames[0])
    s.frame(frames[1], stop=(9, 3))
    s.frame(frames[2])
    s.drain()
    s.check_results()
    # cut exactly at a row boundary
    s.frame(frames[3], stop=(20, 0))
    s.frame(frames[4])
    s.drain()
    s.check_results()
