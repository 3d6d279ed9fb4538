from hdr_scenario import HG, LG, REG


def build(s):
    # Reset with both streams stopped in mid-frame, a read in the first cycle after it, then
    # a reset with both sources still presenting: their beats after the reset start frames
    # without tuser under the reset geometry, which drops them up to the next tuser.
    s.plusargs.update({"sink_stall_pct": 20})
    width, height = 64, 24
    s.program(width, height)
    pairs = s.captures(8, height, width, steps=[(0, 2), (2, 0)])
    s.pair(*pairs[0], skew=4)
    s.frame_on(HG, pairs[1][0], stop=(14, 5))
    s.frame_on(LG, pairs[1][1], stop=(12, 2))
    s.reset(3)
    s.check(REG["ID"])
    s.check(REG["GEOMETRY"])
    s.check(REG["FRAME_COUNT"])
    s.program(width, height)
    s.pair(*pairs[2])
    s.frame_on(HG, pairs[3][0], stop=(3, 0))
    s.frame_on(LG, pairs[3][1], stop=(2, 3))
    s.reset(2, running=True)
    s.check(REG["RATIO"])
    s.frame_on(HG, pairs[3][0], first_row=3, tuser=False)
    s.frame_on(LG, pairs[3][1], first_row=3, tuser=False)
    s.program(width, height)
    for hg, lg in pairs[4:]:
        s.pair(hg, lg, skew=-3)
    s.drain()
    s.check_results()
