STEPS = [(0, 2), (2, -2), (-4, 0), (4, 4), (-2, -4)]


def build(s):
    width, height = 256, 64
    noise = 0.02 * 4095
    s.measure = ["motion"]
    s.targets = {"motion": {"vectors": [[0, 0]] + [list(v) for v in STEPS], "min_fraction": 0.95,
                            "first_frame": 1}}
    s.program(width, height)
    for image in s.moving_frames(6, height, width, STEPS, noise=noise, amplitude=1200):
        s.frame(image)
    s.drain()
    s.check_results()
