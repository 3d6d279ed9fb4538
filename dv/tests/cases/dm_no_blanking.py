def build(s):
    # frames back to back, with no idle cycle between beats, rows or frames
    width, height = 160, 16
    s.program(width, height, phase=1)
    for image in s.color_frames(5, height, width, phase=1, steps=[(0, 2), (2, 0)]):
        s.frame(image, gap=0, row_gap=0)
    s.drain()
    s.check_results()
