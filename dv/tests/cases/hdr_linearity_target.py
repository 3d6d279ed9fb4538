import numpy as np

import stn_hdr_model as hm

RATIOS = (16.0, 4.0, 5.3)
BLACK = 64


def ramp(height, width, top):
    """Scene rising from 0 to top in raster order of the columns, so that neighbouring rows
    fill in the levels between two columns"""
    order = np.arange(width)[None, :] * height + np.arange(height)[:, None]
    return top * order / float(width * height - 1)


def build(s):
    # A static noiseless ramp over the whole merged range for each R, with LG made with the exact
    # ratio and R programmed to the nearest register value. Every output must be within
    # R/2 + 1 DN of the scene.
    width, height = 1024, 8
    s.measure = ["linearity"]
    s.targets = {"linearity": {}}
    for index, ratio in enumerate(RATIOS):
        sensor = hm.Sensor(ratio, black_hg=BLACK, black_lg=BLACK)
        cfg = sensor.registers()
        if index == 0:
            s.program(width, height, **cfg)
        else:
            s.set(**cfg)
        scene = ramp(height, width, (hm.PIX_MAX - BLACK) * ratio)
        hg, lg = sensor.capture(scene, None, noise=False)
        s.add_truth(scene)
        s.pair(hg, lg, skew=5)
        s.drain()
        s.check_results()
