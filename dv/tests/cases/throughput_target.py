def build(s):
    width, height = 3840, 64
    s.measure = ["ready_drop"]
    s.targets = {"ready_drop": {"max": 0}}
    s.plusargs.update({"watchdog": 400000})
    s.program(width, height)
    for image in s.moving_frames(3, height, width, [(0, 2), (2, 0)], noise=20):
        s.frame(image)
    s.drain()
    s.check_results()
