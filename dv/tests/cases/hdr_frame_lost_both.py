from hdr_scenario import HG, LG


def build(s):
    # Both sources skip the same frame: no pair opens and nothing is reported
    width, height = 64, 16
    s.program(width, height)
    s.pair_window(s.rows(4))
    pairs = s.captures(4, height, width, steps=[(0, 2), (0, -2)])
    for index, (hg, lg) in enumerate(pairs):
        for stream, image in ((HG, hg), (LG, lg)):
            if index == 1:
                s.idle(s.rows(height), stream)
            else:
                s.frame_on(stream, image)
    s.drain()
    s.check_results()
