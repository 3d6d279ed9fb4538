import numpy as np

import stn_hdr_model as hm

SENSOR = {"ratio": 4.0, "read_hg": 2.0, "read_lg": 2.0, "black_hg": 64, "black_lg": 64}
# electrons: six levels where HG stays below the knee, four where HG clips and LG does not
LEVELS = {"hg": (20, 100, 400, 1000, 1800, 2600), "lg": (4500, 7000, 10000, 14000)}


def build(s):
    # Static flat patches with read and shot noise on both streams and NOISE programmed from the
    # same sensor. The output deviation must stay within 1.1 sigma_HG below the knee and
    # 1.1 R sigma_LG where HG clips, and at most 1% of the pixels may have wm < 1/2. Each pair
    # is drained and its statistics read, so the block's STAT_LOW_WM is held to the model's.
    width, height = 128, 32
    sensor = hm.Sensor(**SENSOR)
    s.program(width, height, **sensor.registers())
    rng = s.rng("noise")
    frames, levels, regions = [], [], {}
    for region, values in LEVELS.items():
        for level in values:
            scene = np.full((height, width), float(level))
            hg, lg = sensor.capture(scene, rng)
            regions[str(len(frames))] = region
            frames.append(len(frames))
            levels.append(level)
            s.add_truth(scene)
            s.pair(hg, lg, skew=3)
            s.drain()
            s.check_results()
    s.measure = ["noise"]
    s.targets = {"noise": {"frames": frames, "levels": levels, "regions": regions, "ratio": 1.1,
                           "low_wm": 0.01}, "sensor": SENSOR}
