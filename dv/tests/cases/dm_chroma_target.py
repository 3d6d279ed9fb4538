import numpy as np

import stn_dm_model as dm
from dm_scenario import chroma_range_knots, chroma_spatial_weights, flat_chroma_noise

SIGMA = 0.02 * dm.PIX_MAX        # raw noise, 2% of full scale


def build(s):
    # A flat mid-gray patch and a vertical step of R-G +800 DN and B-G -800 DN, both with the
    # same Gaussian noise on the mosaic, each sent with the chroma filter off and then on. The
    # filter must halve the spread of R-G and B-G and widen the 10-90% transition of the step's
    # R-G by at most a pixel. The registers are those a user would set for this noise: a flat
    # chroma sigma of 1.2 raw sigmas and T of two raw sigmas.
    width, height = 96, 64
    s.measure = ["chroma_noise"]
    s.targets = {"chroma_noise": {"flat_off": 0, "flat_on": 1, "step_off": 2, "step_on": 3,
                                  "ratio": 0.5, "widening": 1.0}}
    profile = {"csw": chroma_spatial_weights(3.0), "cnoise": flat_chroma_noise(1.2 * SIGMA),
               "crange": chroma_range_knots(2.0)}
    s.program(width, height, phase=0, chroma=False, threshold=int(round(2 * SIGMA)),
              profile=profile)
    scenes = s.scenes("noise")
    flat = np.full((height, width, 3), 2048.0)
    step = flat.copy()
    step[:, width // 2:, 0] += 800
    step[:, width // 2:, 2] -= 800
    for image in (flat, step):
        mosaic = scenes.noisy(scenes.mosaic(image, 0), SIGMA)
        for chroma in (0, dm.CTRL_CHROMA_EN):
            s.write(dm.REG_CTRL, chroma)
            s.add_truth(image)
            s.frame(mosaic)
    s.drain()
    s.check_results()
