import numpy as np

import stn_dm_model as dm
from scenario import load_case

CHROMA_SCALE = 4


def strong_colors():
    colors = []
    for color in load_case("dm_cpsnr_target").COLORS:
        gray = sum(color) / 3.0
        colors.append(tuple(int(round(gray + CHROMA_SCALE * (value - gray))) for value in color))
    return colors


def build(s):
    # The edge scenes of dm_cpsnr_target with each color's chroma scaled fourfold about its
    # gray level, in all four phases, the chroma filter off. Every frame must gain at least
    # 3 dB of CPSNR over a bilinear demosaic of the same mosaic.
    width, height = 128, 64
    colors = strong_colors()
    s.measure = ["cpsnr"]
    s.program(width, height, phase=0, chroma=False, threshold=16)
    scenes = s.scenes("scenes")
    edges = scenes.slanted_edges(height, width, colors, angle=0.12)
    steep = scenes.slanted_edges(height, width, colors, angle=1.35, period=12)
    names = []
    for label, image in (("edges", edges), ("steep edges", steep)):
        for phase, pattern in enumerate(("RGGB", "GRBG", "GBRG", "BGGR")):
            s.write(dm.REG_BAYER, phase)
            s.add_truth(np.clip(image, 0, 4095))
            s.frame(scenes.mosaic(image, phase))
            names.append("%s %s" % (label, pattern))
    s.targets = {"cpsnr": {"gain": 3.0, "frames": list(range(len(names))), "names": names}}
    s.drain()
    s.check_results()
