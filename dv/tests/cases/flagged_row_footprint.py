import numpy as np


def build(s):
    width, height = 64, 48
    s.program(width, height)
    frames = s.moving_frames(3, height, width, [(0, 2)], noise=20)
    scenes = s.scenes("dark")
    # a dark flat band around the short row, where zero padding stands out
    for image in frames:
        image[16:32, :] = scenes.noisy(np.full((16, width), 60), 3)
    s.frame(frames[0], short={24: 6})
    s.drain()
    s.check_results()
    for image in frames[1:]:
        s.frame(image)
        s.drain()
        s.check_results()
