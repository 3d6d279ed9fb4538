def build(s):
    # One clock later than hdr_late_partner_inside: the late stream is absent from the pair,
    # its start is a late partner and its frame is discarded, and the next pair is whole.
    width, height = 256, 8
    window = 100
    s.program(width, height)
    s.pair_window(window)
    pairs = s.captures(4, height, width, steps=[(0, 2), (0, -2)])
    for skew, (hg, lg) in zip((window + 4, -(window + 4)), pairs[:2]):
        s.pair(hg, lg, skew=skew)
        s.drain()
        s.check_results()
    s.pair(*pairs[2])
    s.drain()
    s.check_results()
