import numpy as np


def build(s):
    # Bright bands along all four edges, 4, 8, 16 and 32 pixels wide, so the first and last two
    # samples of levels 0 to 3 in turn differ from their neighbours
    width, height = 128, 128
    s.program(width, height)
    scenes = s.scenes("scene")
    for band in (4, 8, 16, 32):
        image = scenes.hdr_texture(height, width, low=100.0, high=2000.0)
        edge = np.zeros((height, width), dtype=bool)
        edge[:band, :] = edge[-band:, :] = True
        edge[:, :band] = edge[:, -band:] = True
        image[edge] = np.minimum(image[edge] * 24, 65535)
        s.frame(image)
    s.drain()
    s.check_results()
