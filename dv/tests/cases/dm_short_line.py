def build(s):
    width, height = 64, 24
    s.program(width, height)
    frames = s.color_frames(4, height, width, steps=[(0, 2)])
    s.frame(frames[0])
    s.frame(frames[1], short={5: 3, height - 1: 1})
    s.drain()
    s.check_results()
    for image in frames[2:]:
        s.frame(image)
        s.drain()
        s.check_results()
