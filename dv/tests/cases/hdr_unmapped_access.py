from hdr_scenario import REG, HdrRegisters

UNMAPPED = (0x020, 0x028, 0x02C, 0x054, 0x0FC, 0x140, 0x17C, 0x1C4, 0x1FC, 0x240, 0x800, 0xFFC)
NEIGHBOURS = (REG["ID"], REG["CTRL"], REG["GEOMETRY"], REG["RATIO"], REG["CLIP"], REG["PAIR_WINDOW"],
              REG["IRQ_ENABLE"], REG["SAT_BASE"] + 60, REG["NOISE_BASE"] + 64, REG["MOTION_BASE"],
              REG["MOTION_BASE"] + 60)


def build(s):
    # Reads and writes of unmapped addresses, idle and during a frame: reads return zero,
    # writes change no register, and the pairs around them are processed whole
    width, height = 64, 16
    s.program(width, height)
    pairs = s.captures(3, height, width, steps=[(0, 2), (0, -2)])
    s.pair(*pairs[0], skew=3)
    s.drain()

    for addr in UNMAPPED:
        s.check(addr)
        s.write(addr, 0xFFFFFFFF)
        s.check(addr)
    for addr in NEIGHBOURS:
        s.check(addr)
    s.check_results()

    idle = HdrRegisters()
    beats = s.row_beats(width)
    for index, addr in enumerate(UNMAPPED[:6]):
        s.read_at("accept", 2, addr, idle.read(addr), count=beats * (2 * index + 1) + 3)
        s.write_at("accept", 2, addr, 0xFFFFFFFF, count=beats * (2 * index + 2) + 5)
    s.pair(*pairs[1], skew=-5)
    s.drain()
    for addr in NEIGHBOURS:
        s.check(addr)
    s.check_results()

    s.pair(*pairs[2])
    s.drain()
    s.check_results()
