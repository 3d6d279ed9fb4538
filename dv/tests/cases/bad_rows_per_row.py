def build(s):
    width, height = 64, 48
    s.program(width, height)
    # frame 0 writes buffer 0 first, writes are never speculative
    s.inject_write(s.beat_address(0, height - 1, 4), 1)
    frames = s.moving_frames(3, height, width, [(0, 2)], noise=20)
    s.frame(frames[0], short={0: 3})
    s.drain()
    s.check_results()
    for image in frames[1:]:
        s.frame(image)
        s.drain()
        s.check_results()
