from hdr_scenario import HG, LG


def build(s):
    # The HG source skips its second frame. With a window of four rows, LG's frame pairs
    # with nothing, HG is absent and padded, and both streams pair again at the third frame.
    width, height = 64, 16
    s.program(width, height)
    s.pair_window(s.rows(4))
    pairs = s.captures(4, height, width, steps=[(0, 2), (0, -2)])
    for index, (hg, lg) in enumerate(pairs):
        if index == 1:
            s.idle(s.rows(height), HG)
        else:
            s.frame_on(HG, hg)
        s.frame_on(LG, lg)
    s.drain()
    s.check_results()
