def build(s):
    s.build["MAX_WIDTH"] = 8192
    s.plusargs.update({"watchdog": 400000})
    width, height = 8192, 12
    s.program(width, height, phase=2)
    for image in s.color_frames(2, height, width, phase=2, steps=[(0, 4)]):
        s.frame(image)
    s.drain()
    s.check_results()
