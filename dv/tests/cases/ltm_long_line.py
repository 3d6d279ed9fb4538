def build(s):
    width, height = 64, 64
    s.program(width, height)
    scenes = s.scenes("scene")
    frames = [scenes.hdr_texture(height, width) for _ in range(5)]
    s.frame(frames[0], long={10: (3, True)})
    # the last row runs on with a tlast two beats late
    s.frame(frames[1], long={height - 1: (2, True)})
    s.frame(frames[2])
    s.drain()
    s.check_results()
    # the last row runs on without tlast and the next tuser ends the discard
    s.frame(frames[3], long={height - 1: (3, False)})
    s.frame(frames[4])
    s.drain()
    s.check_results()
