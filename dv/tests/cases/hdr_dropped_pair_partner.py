from hdr_scenario import HG, LG


def build(s):
    # A pair opened under an illegal geometry with no partner: the opening frame is dropped
    # with CONFIG_ERR, the other stream is absent (PAIR_MISSED) and is not padded, and the
    # next legal pair is whole. Then the same with LG opening and an illegal R.
    width, height = 32, 16
    s.program(width, height)
    s.pair_window(64)
    pairs = s.captures(4, height, width, steps=[(0, 2), (0, -2)])
    for stream, bad in ((HG, {"width": 12}), (LG, {"ratio": 0x100001})):
        s.set(**bad)
        s.frame_on(stream, pairs[0][0 if stream == HG else 1])
        s.idle(s.rows(height), HG)
        s.idle(s.rows(height), LG)
        s.set(width=width, ratio=0x40000)
        s.pair(*pairs[1], skew=5)
        s.drain()
        s.check_results()
        s.clear_status()
