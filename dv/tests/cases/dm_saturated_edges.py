import numpy as np

import stn_dm_model as dm

HIGH, LOW = 3800, 300

# red, green, blue and yellow, each channel near full scale or near black
COLORS = [(HIGH, LOW, LOW), (LOW, HIGH, LOW), (LOW, LOW, HIGH), (HIGH, HIGH, LOW)]


def build(s):
    # Noiseless edges between saturated colors, where the color differences jump by several
    # thousand DN across every edge, with the chroma filter off. Every frame must gain at
    # least 3 dB of CPSNR over a bilinear demosaic of the same mosaic.
    width, height = 128, 64
    s.measure = ["cpsnr"]
    s.program(width, height, phase=0, chroma=False, threshold=16)
    scenes = s.scenes("scenes")
    edges = scenes.slanted_edges(height, width, COLORS, angle=0.12)
    steep = scenes.slanted_edges(height, width, COLORS, angle=1.35, period=12)
    rgb = {"edges RGGB": edges, "edges BGGR": edges, "steep edges GRBG": steep,
           "steep edges GBRG": steep}
    phases = [0, 3, 1, 2]
    frames = []
    for phase, (name, image) in zip(phases, rgb.items()):
        s.write(dm.REG_BAYER, phase)
        s.add_truth(np.clip(image, 0, 4095))
        s.frame(scenes.mosaic(image, phase))
        frames.append(len(frames))
    s.targets = {"cpsnr": {"gain": 3.0, "frames": frames, "names": list(rgb)}}
    s.drain()
    s.check_results()
