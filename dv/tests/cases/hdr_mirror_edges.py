import numpy as np


def build(s):
    # Uncorrelated pixels over the whole range make every mirrored row and column of the
    # motion box count on all four sides, with odd quad counts across and down
    rng = s.rng("pixels")
    for width, height in ((20, 10), (36, 14), (64, 8)):
        s.program(width, height)
        for level in ((0, 4096), (1000, 2600)):
            hg = rng.integers(level[0], level[1], size=(height, width))
            lg = np.clip(hg // 4 + rng.integers(-40, 40, size=(height, width)) + 48, 0, 4095)
            s.pair(hg, lg, skew=2)
        s.drain()
        s.check_results()
