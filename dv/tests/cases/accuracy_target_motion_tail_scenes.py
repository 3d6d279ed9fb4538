import numpy as np

import stn_model as m
from scenario import load_case

SEEDS = ["acorn", "alder", "anvil", "aspen", "badger", "basil", "beacon", "bramble",
         "canyon", "cobalt", "comet", "coral", "dune", "falcon", "fennel", "flint",
         "garnet", "glacier", "harbor", "hazel", "indigo", "iris", "jasper", "juniper",
         "kestrel", "lagoon", "larch", "lichen", "maple", "meadow", "nectar", "nutmeg",
         "onyx", "orchid", "pebble", "pine", "quartz", "quill", "raven", "reed",
         "saffron", "sage", "tundra", "umber", "violet", "willow", "yarrow", "zephyr"]
FRAMES = 6
NOISE_RAISE = 32                     # up to 2 DN in 8.4
WAVES = 6
WAVE_PEAK = 400.0                    # largest amplitude of each sinusoid
TEXTURE = 150                        # per-pixel texture, uniform within +-TEXTURE


def profile(rng):
    taps = [(i, j) for i in range(-2, 3) for j in range(-2, 3)]
    spatial = [255 - 40 * (i * i + j * j) + int(rng.integers(-20, 21)) for i, j in taps]
    noise = [16 * (4 + 3 * k) + int(rng.integers(0, NOISE_RAISE + 1)) for k in range(m.NOISE_N)]
    ranges = [255 - 16 * k + int(rng.integers(-8, 9)) for k in range(m.RANGE_N)]
    return {
        "spatial_w": [int(v) for v in np.clip(spatial, 0, 255)],
        "noise": noise,
        "range": [int(v) for v in np.clip(ranges, 0, 255)],
        # ends at 25 in knot 15, the fixed knot 16 is zero
        "motion": [250 - 15 * k for k in range(m.MOTION_N)],
    }


def canvas(s, seed, height, width):
    rng = s.rng("waves/" + seed)
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    image = np.full((height, width), 2048.0)
    for amplitude in rng.uniform(0, WAVE_PEAK, WAVES):
        angle = rng.uniform(0, np.pi)
        period = rng.uniform(8, 64)
        phase = rng.uniform(0, 2 * np.pi)
        position = x * np.cos(angle) + y * np.sin(angle)
        image += amplitude * np.sin(2 * np.pi * position / period + phase)
    texture = s.rng("texture/" + seed).uniform(-TEXTURE, TEXTURE, (height, width))
    return np.clip(image + texture, 0, 4095)


def build(s, seeds=SEEDS):
    tail = load_case("accuracy_target_motion_tail")
    width, height = 128, 32
    s.measure = ["accuracy"]
    s.targets = {"accuracy": {"mae": 0.5, "max": 2}}
    for seed in seeds:
        tail.sequence(s, seed, width, height, FRAMES, profile, canvas)
