from hdr_scenario import HG, LG, REG, err_bit


def build(s):
    # A pair with a short HG row and a long LG row sets one error bit per stream. Each W1C
    # write of ERR_STATUS then clears only the bits it writes as 1 in its enabled lanes: a
    # bit that is already clear, the HG bit, the LG bit with its lane off, then the LG bit.
    width, height = 32, 16
    s.program(width, height)
    pairs = s.captures(2, height, width, steps=[(0, 2), (0, -2)])
    s.frame_on(HG, pairs[0][0], short={3: 2})
    s.frame_on(LG, pairs[0][1], long={4: (2, True)})
    s.drain()
    s.check(REG["ERR_STATUS"])

    s.write(REG["ERR_STATUS"], err_bit(HG, "LONG_LINE"))
    s.check(REG["ERR_STATUS"])
    s.write(REG["ERR_STATUS"], err_bit(HG, "SHORT_LINE"))
    s.check(REG["ERR_STATUS"])
    s.write_lanes(REG["ERR_STATUS"], err_bit(LG, "LONG_LINE"), 0x1)
    s.check(REG["ERR_STATUS"])
    s.write(REG["ERR_STATUS"], err_bit(LG, "LONG_LINE"))
    s.check(REG["ERR_STATUS"])

    s.clear_status()
    s.pair(*pairs[1])
    s.drain()
    s.check_results()
