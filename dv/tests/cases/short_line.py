def build(s):
    width, height = 64, 32
    s.program(width, height)
    frames = s.moving_frames(4, height, width, [(0, 2)], noise=20)
    s.frame(frames[0])
    s.frame(frames[1], short={10: 5, 27: 1})
    s.drain()
    s.check_results()
    for image in frames[2:]:
        s.frame(image)
        s.drain()
        s.check_results()
