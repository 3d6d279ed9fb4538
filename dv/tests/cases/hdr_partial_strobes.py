from hdr_scenario import REG


def build(s):
    # Writes with some byte lanes off keep the other lanes, in the shadowed registers, the
    # tables and IRQ_ENABLE. A SAT or MOTION entry above 1024 after the lanes are merged is
    # stored as 1024. The pair after the writes runs with the merged values.
    width, height = 48, 16
    s.program(width, height)
    pairs = s.captures(2, 12, 40, steps=[(0, 2), (0, -2)], seed="merged")
    s.pair(*s.captures(1, height, width)[0])
    s.drain()
    s.check_results()

    # geometry 40 x 12 one lane at a time, the other lanes carry junk
    s.write_lanes(REG["GEOMETRY"], 0xFFFF5528, 0x1)
    s.check(REG["GEOMETRY"])
    s.write_lanes(REG["GEOMETRY"], 0xA50C5555, 0x4)
    s.check(REG["GEOMETRY"])
    s.write_lanes(REG["BLACK_HG"], 0xFFFF0150, 0x1)
    s.write_lanes(REG["BLACK_LG"], 0x00000000, 0x0)
    s.write_lanes(REG["RATIO"], 0x0005FFFF, 0x4)
    s.write_lanes(REG["CLIP"], 0xFFFF0E5A, 0x3)
    s.write_lanes(REG["CTRL"], 0xFFFFFF05, 0x1)
    s.write_lanes(REG["CTRL"], 0x00000000, 0xE)
    for addr in (REG["BLACK_HG"], REG["BLACK_LG"], REG["RATIO"], REG["CLIP"], REG["CTRL"]):
        s.check(addr)

    # table entries: a high lane that takes an entry past 1024, and a low lane alone
    s.write_lanes(REG["SAT_BASE"] + 4 * 12, 0x00000700, 0x2)
    s.write_lanes(REG["SAT_BASE"] + 4 * 13, 0xFFFFFF40, 0x1)
    s.write_lanes(REG["MOTION_BASE"] + 4 * 6, 0x0000FF00, 0x2)
    s.write_lanes(REG["NOISE_BASE"] + 4 * 3, 0x00000F00, 0x2)
    for addr in (REG["SAT_BASE"] + 48, REG["SAT_BASE"] + 52, REG["MOTION_BASE"] + 24, REG["NOISE_BASE"] + 12):
        s.check(addr)

    # interrupt enable, and a W1C of IRQ_STATUS without the lane of its bits
    s.write_lanes(REG["IRQ_ENABLE"], 0xFFFFFF01, 0x1)
    s.check(REG["IRQ_ENABLE"])
    s.write_lanes(REG["IRQ_STATUS"], 0x00000003, 0x2)
    s.check(REG["IRQ_STATUS"])
    s.write(REG["IRQ_ENABLE"], 0)
    for hg, lg in pairs:
        s.pair(hg, lg, skew=2)
    s.drain()
    s.check_results()
