import stn_dm_model as dm


def build(s):
    # Uncorrelated pixels make every mirrored tap count on all four sides, and every phase
    # puts each color on each edge.
    width, height = 24, 12
    s.program(width, height, threshold=0)
    rng = s.rng("pixels")
    for phase in range(4):
        s.write(dm.REG_BAYER, phase)
        s.frame(rng.integers(0, 4096, size=(height, width)))
        s.frame(rng.integers(1500, 2600, size=(height, width)))
    s.drain()
    s.check_results()
