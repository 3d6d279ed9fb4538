import numpy as np

import stn_hdr_model as hm

SENSOR = {"ratio": 4.0, "read_hg": 2.0, "read_lg": 2.0, "black_hg": 64, "black_lg": 64}
WIDTH, HEIGHT = 128, 96
BAR = 8
BAR_ROWS = (16, 80)
BAR_LEFT = 52                    # HG time; LG sees the bar BAR pixels to the right
BAR_LEVEL = 12000.0              # clips HG, inside LG's range at R = 4


def scenes(s, seed="background", shift=BAR):
    """The scene at HG time and at LG time: a texture within HG's range and a bright bar"""
    texture = s.scenes(seed).texture(HEIGHT, WIDTH, mean=2048, amplitude=1800, smooth=2)
    background = 200.0 + 2300.0 * texture / 4095.0
    early = background.copy()
    late = background.copy()
    top, bottom = BAR_ROWS
    early[top:bottom, BAR_LEFT:BAR_LEFT + BAR] = BAR_LEVEL
    late[top:bottom, BAR_LEFT + shift:BAR_LEFT + shift + BAR] = BAR_LEVEL
    return early, late


def build(s):
    # A bar 8 pixels wide and 64 rows tall that clips HG moves 8 pixels across its width between
    # the HG and the LG capture, over a texture within HG's range. The same captures are sent
    # with motion weighting on and then off. In the moving region (both bar positions dilated by
    # 4 pixels) at least 95% of the output must lie within 4 sigma of the LG-time scene with
    # motion on, and below 80% with it off.
    sensor = hm.Sensor(**SENSOR)
    s.program(WIDTH, HEIGHT, **sensor.registers())
    early, late = scenes(s)
    hg, lg = sensor.capture(early, s.rng("noise"), lg_scene=late)
    for index, motion_en in enumerate((1, 0)):
        if index:
            s.set(motion_en=motion_en)
        s.add_truth(late)
        s.pair(hg, lg, skew=3)
        s.drain()
        s.check_results()
    s.measure = ["motion"]
    s.targets = {"motion": {"on": 0, "off": 1, "rows": list(BAR_ROWS),
                            "lefts": [BAR_LEFT, BAR_LEFT + BAR], "bar": BAR, "dilate": 4,
                            "sigmas": 4, "on_min": 0.95, "off_max": 0.80}, "sensor": SENSOR}
