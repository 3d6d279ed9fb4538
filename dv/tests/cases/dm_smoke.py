def build(s):
    width, height = 32, 16
    s.program(width, height, phase=0, chroma=True)
    s.check(0x000)
    for image in s.color_frames(2, height, width, phase=0, steps=[(2, 2)]):
        s.frame(image)
    s.drain()
    s.check_results()
