def build(s):
    width, height = 64, 24
    s.program(width, height)
    frames = s.color_frames(8, height, width, steps=[(2, 2), (-2, 0)])
    s.frame(frames[0])
    s.frame(frames[1], stop=(9, 3))
    s.frame(frames[2])
    s.drain()
    s.check_results()
    # cut exactly at a row boundary, and inside the first row
    s.frame(frames[3], stop=(20, 0))
    s.frame(frames[4], stop=(0, 5))
    s.frame(frames[5])
    s.drain()
    s.check_results()
    for image in frames[6:]:
        s.frame(image)
        s.drain()
        s.check_results()
