import numpy as np

import stn_hdr_model as hm
from scenario import load_case

SENSOR = {"ratio": 4.0, "read_hg": 2.0, "read_lg": 2.0, "black_hg": 64, "black_lg": 64}


def build(s):
    # Static noisy scenes over the merged range and two motion scenes, measured against the
    # float model. The float model finds its own wm on the static pairs and takes the bit-exact
    # wm on the motion pairs.
    width, height = 128, 64
    sensor = hm.Sensor(**SENSOR)
    s.program(width, height, **sensor.registers())
    rng = s.rng("noise")
    scenes = s.scenes("static")
    static = [scenes.scene(height, width, 50, 15000), scenes.scene(height, width, 500, 6000),
              np.tile(np.linspace(0.0, 16000.0, width), (height, 1))]
    for scene in static:
        s.pair(*sensor.capture(scene, rng), skew=3)
    # texture moved by two pixels between the captures, and the clipping bar of the motion case
    moving = scenes.scene(height, width + 2, 50, 15000)
    s.pair(*sensor.capture(moving[:, :width], rng, lg_scene=moving[:, 2:]), skew=3)
    bar = load_case("hdr_motion_target")
    s.drain()
    s.program(bar.WIDTH, bar.HEIGHT)
    early, late = bar.scenes(s)
    s.pair(*sensor.capture(early, rng, lg_scene=late), skew=3)
    s.drain()
    s.check_results()
    s.measure = ["accuracy"]
    s.targets = {"accuracy": {"mae": 0.5, "max": 2, "shared_wm": [3, 4]}, "sensor": SENSOR}
