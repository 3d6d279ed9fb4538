from hdr_scenario import HG, LG


def build(s):
    # The LG source skips its second frame: HG's frame runs alone with LG padded
    width, height = 64, 16
    s.program(width, height)
    s.pair_window(s.rows(4))
    pairs = s.captures(4, height, width, steps=[(0, 2), (0, -2)])
    for index, (hg, lg) in enumerate(pairs):
        s.frame_on(HG, hg)
        if index == 1:
            s.idle(s.rows(height), LG)
        else:
            s.frame_on(LG, lg)
    s.drain()
    s.check_results()
