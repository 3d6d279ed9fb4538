import stn_model as m
from scenario import default_profile, flat_noise_knots

CURRENT_WEIGHT = 0.25
SIGMA = 40.0


def build(s):
    width, height, count = 128, 64, 16
    s.measure = ["variance"]
    s.targets = {"variance": {"a": CURRENT_WEIGHT, "sigma": SIGMA, "skip_frames": 8,
                              "tolerance": 0.10}}
    profile = default_profile()
    profile["noise"] = flat_noise_knots(SIGMA)
    profile["motion"] = [int(round(256 * (1 - CURRENT_WEIGHT)))] * m.MOTION_N
    # spatial filter off, fixed alpha, the zero-vector bias wins every block
    s.program(width, height, ctrl=m.CTRL_TEMPORAL_EN, motion_shift=7, zero_bias=(1 << 18) - 1,
              profile=profile)
    scenes = s.scenes("noise")
    for index in range(count):
        s.frame(scenes.noisy(scenes.flat(height, width, 2048), SIGMA))
    s.drain()
    s.check_results()
