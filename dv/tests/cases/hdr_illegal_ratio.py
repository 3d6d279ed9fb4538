from hdr_scenario import HG, LG


def build(s):
    # R just below 1.0 and just above 16.0 drop the pair with RATIO_ERR on both streams; both
    # limits themselves are legal
    width, height = 32, 16
    s.program(width, height)
    pairs = s.captures(4, height, width, ratio=4.0, steps=[(0, 2), (0, -2)])
    for bad in (0xFFFF, 0x100001):
        s.set(ratio=bad)
        for stream, image in ((HG, pairs[0][0]), (LG, pairs[0][1])):
            s.frame_on(stream, image)
        s.set(ratio=0x40000)
        s.pair(*pairs[1])
        s.drain()
        s.check_results()
        s.clear_status()
    for limit in (0x10000, 0x100000):
        s.set(ratio=limit)
        s.pair(*pairs[2])
        s.drain()
        s.check_results()
