import numpy as np

import stn_model as m
from scenario import crop

SEEDS = ["amber", "birch", "cedar", "delta", "ember", "fjord", "grove", "heron"]
NOISE_SIGMA = 30.0
WAVES = 6
WAVE_PEAK = 400.0
TEXTURE = 150
STEP = (-2, -2)  # crop window, so the scene moves right and down
MARGIN = 16


def profile(rng):
    taps = [(i, j) for i in range(-2, 3) for j in range(-2, 3)]
    spatial = [255 - 40 * (i * i + j * j) + int(rng.integers(-20, 21)) for i, j in taps]
    ranges = [255 - 16 * k + int(rng.integers(-8, 9)) for k in range(m.RANGE_N)]
    return {
        "spatial_w": [int(v) for v in np.clip(spatial, 0, 255)],
        "noise": [16 * (4 + 3 * k) for k in range(m.NOISE_N)],
        "range": [int(v) for v in np.clip(ranges, 0, 255)],
        # ends at 25 in knot 15, the fixed knot 16 is zero
        "motion": [250 - 15 * k for k in range(m.MOTION_N)],
    }


def canvas(s, seed, height, width):
    rng = s.rng("waves/" + seed)
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    amplitudes = rng.uniform(0.5, 1.0, WAVES)
    amplitudes *= WAVE_PEAK / amplitudes.sum()
    image = np.full((height, width), 2048.0)
    for amplitude in amplitudes:
        angle = rng.uniform(0, np.pi)
        period = rng.uniform(8, 64)
        phase = rng.uniform(0, 2 * np.pi)
        position = x * np.cos(angle) + y * np.sin(angle)
        image += amplitude * np.sin(2 * np.pi * position / period + phase)
    texture = s.scenes("texture/" + seed).texture(height, width, amplitude=TEXTURE)
    return image + texture - 2048


def sequence(s, seed, width, height, count, profile_of=profile, canvas_of=canvas, motion_shift=1):
    # SCENE_CUT keeps the first frame of a scene from blending with the last one of the previous scene
    ctrl = m.CTRL_SPATIAL_EN | m.CTRL_TEMPORAL_EN | m.CTRL_SCENE_CUT
    s.program(width, height, ctrl=ctrl, motion_shift=motion_shift, zero_bias=16,
              profile=profile_of(s.rng("tables/" + seed)))
    scene = canvas_of(s, seed, height + 2 * MARGIN, width + 2 * MARGIN)
    noise = s.scenes("noise/" + seed)
    for index in range(count):
        top, left = MARGIN + index * STEP[0], MARGIN + index * STEP[1]
        image = noise.noisy(crop(scene, top, left, height, width), NOISE_SIGMA)
        s.frame(image)
    s.drain()
    s.check_results()


def build(s, seeds=SEEDS):
    width, height = 128, 32
    s.measure = ["accuracy"]
    s.targets = {"accuracy": {"mae": 0.5, "max": 2}}
    for seed in seeds:
        sequence(s, seed, width, height, 6)
