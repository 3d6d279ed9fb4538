def build(s):
    width, height = 64, 16
    s.program(width, height)
    frames = s.color_frames(7, height, width, steps=[(0, -2)])
    s.frame(frames[0])
    # the last row runs on with a tlast two beats late
    s.frame(frames[1], long={height - 1: (2, True)})
    for image in frames[2:4]:
        s.frame(image)
        s.drain()
        s.check_results()
    # the last row runs on without tlast and the next tuser ends the discard
    s.frame(frames[4], long={height - 1: (3, False)})
    for image in frames[5:]:
        s.frame(image)
        s.drain()
        s.check_results()
