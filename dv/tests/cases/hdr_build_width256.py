from hdr_scenario import HG, LG


def build(s):
    # The widest frame of the build, then one four pixels wider, which is illegal
    s.build["MAX_WIDTH"] = 256
    width, height = 256, 8
    s.program(width, height)
    pairs = s.captures(3, height, width, steps=[(0, 2), (0, -2)])
    s.frames(pairs[:2], skew=s.rows(1))
    s.drain()
    s.check_results()
    s.program(width + 4, height)
    wide = s.captures(1, height, width + 4, seed="wide")[0]
    s.frame_on(HG, wide[0])
    s.frame_on(LG, wide[1])
    s.program(width, height)
    s.pair(*pairs[2], skew=-2)
    s.drain()
    s.check_results()
