import numpy as np


def build(s):
    width, height = 128, 64
    s.measure = ["accuracy"]
    s.targets = {"accuracy": {"mae": 0.5, "max": 2}}
    s.program(width, height)
    clean = s.moving_frames(6, height, width, [(0, 2), (2, -2), (-2, 0)], noise=0)
    rng = s.rng("noise")
    for image in clean:
        # noise of the programmed profile, sigma^2 = 4 + L / 4
        sigma = np.sqrt(4.0 + image / 4.0)
        noisy = np.clip(np.round(image + rng.standard_normal(image.shape) * sigma), 0, 4095)
        s.frame(noisy.astype(np.int64))
    s.drain()
    s.check_results()
