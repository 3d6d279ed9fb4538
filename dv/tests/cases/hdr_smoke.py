from hdr_scenario import REG


def build(s):
    width, height = 32, 16
    s.program(width, height)
    s.check(REG["ID"])
    for hg, lg in s.captures(2, height, width, steps=[(0, 2), (0, -2)]):
        s.pair(hg, lg, skew=3)
    s.drain()
    s.check_results()
