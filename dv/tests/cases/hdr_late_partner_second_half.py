from hdr_scenario import HG, LG


def build(s):
    # LG's start comes ten rows after HG's with a window of two rows. HG's pair runs with LG
    # absent, and because HG has written more than H/2 rows by then, LG's start is no late
    # partner: it opens the next pair, which HG never joins. A whole pair follows.
    width, height = 64, 16
    s.program(width, height)
    s.pair_window(s.rows(2))
    pairs = s.captures(3, height, width, steps=[(0, 2), (0, -2)])
    s.frame_on(HG, pairs[0][0])
    s.idle(s.rows(10), LG)
    s.frame_on(LG, pairs[0][1])
    s.drain()
    s.check_results()
    s.pair(*pairs[1])
    s.drain()
    s.check_results()
