from hdr_scenario import HG, LG


def build(s):
    # Pairs opened with an illegal geometry are dropped with both frames, CONFIG_ERR is set
    # for each stream, and the next legal pair is processed whole
    width, height = 32, 16
    s.program(width, height)
    pairs = s.captures(4, height, width, steps=[(0, 2), (0, -2)])
    for bad_width, bad_height in ((12, 16), (32, 7), (36, 6)):
        s.set(width=bad_width, height=bad_height)
        for stream, image in ((HG, pairs[0][0]), (LG, pairs[0][1])):
            s.frame_on(stream, image)
        s.set(width=width, height=height)
        s.pair(*pairs[1])
        s.drain()
        s.check_results()
        s.clear_status()
