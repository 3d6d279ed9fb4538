from hdr_scenario import REG


def build(s):
    # An access in the first cycle after each reset: a write, then its read back, each reset
    # followed by a pair that must use the new registers
    width, height = 32, 8
    pairs = s.captures(4, height, width, steps=[(0, 2), (0, -2)])
    for cycles, (hg, lg) in zip((1, 2, 5), pairs):
        s.reset(cycles)
        s.write(REG["GEOMETRY"], (height << 16) | width)
        s.check(REG["GEOMETRY"])
        s.check(REG["ID"])
        s.program(width, height)
        s.pair(hg, lg)
        s.drain()
        s.check_results()
