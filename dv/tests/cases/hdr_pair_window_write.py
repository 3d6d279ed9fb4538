from hdr_scenario import HG, LG, REG


def build(s):
    # HG opens a pair under a window of 1000 clocks, and PAIR_WINDOW is written to 100 while
    # the pair waits. The running count meets the new value at once, so LG's start 300 clocks
    # after HG's comes too late: LG is absent and its frame a late partner.
    width, height = 256, 16
    s.program(width, height)
    s.pair_window(1000)
    pairs = s.captures(2, height, width, steps=[(0, 2), (0, -2)])
    s.write_at("accept", 2, REG["PAIR_WINDOW"], 100, count=20)
    s.pair(*pairs[0], skew=300)
    s.drain()
    s.check(REG["PAIR_WINDOW"])
    s.check_results()
    s.pair(*pairs[1], skew=-90)
    s.drain()
    s.check_results()
