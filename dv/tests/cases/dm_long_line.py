def build(s):
    width, height = 64, 24
    s.program(width, height)
    frames = s.color_frames(4, height, width, steps=[(2, 0)])
    s.frame(frames[0])
    s.frame(frames[1], long={7: (2, True), 12: (1, True)})
    s.drain()
    s.check_results()
    for image in frames[2:]:
        s.frame(image)
        s.drain()
        s.check_results()
