def build(s):
    s.build["MAX_WIDTH"] = 8192
    s.plusargs.update({"watchdog": 400000})
    # wider than the default build, rows cross 4 KB boundaries
    width, height = 4160, 8
    s.program(width, height, base1=0x00100000)
    for image in s.moving_frames(3, height, width, [(0, 2), (0, -4)], noise=20):
        s.frame(image)
    s.drain()
    s.check_results()
