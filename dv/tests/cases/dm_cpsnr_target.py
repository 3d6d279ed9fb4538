import numpy as np

import stn_dm_model as dm

# moderately saturated object colors, as in natural scenes
COLORS = [(2600, 2400, 1800), (900, 1000, 1300), (3000, 3100, 2900), (1500, 1200, 900)]


def build(s):
    # Noiseless scenes with known RGB, the chroma filter off. Every frame must gain at least
    # 3 dB of CPSNR over a bilinear demosaic of the same mosaic.
    width, height = 128, 64
    s.measure = ["cpsnr"]
    s.program(width, height, phase=0, chroma=False, threshold=16)
    scenes = s.scenes("scenes")
    rgb = {
        "edges": scenes.slanted_edges(height, width, COLORS, angle=0.12),
        "steep edges": scenes.slanted_edges(height, width, COLORS, angle=1.35, period=12),
        "zone plate": scenes.zone_plate(height, width),
        "texture": scenes.color_texture(height, width, smooth=1),
    }
    frames = []
    for phase, (name, image) in enumerate(rgb.items()):
        s.write(dm.REG_BAYER, phase)
        s.add_truth(np.clip(image, 0, 4095))
        s.frame(scenes.mosaic(image, phase))
        frames.append(len(frames))
    s.targets = {"cpsnr": {"gain": 3.0, "frames": frames, "names": list(rgb)}}
    s.drain()
    s.check_results()
