from hdr_scenario import REG


def build(s):
    # Writes during a frame change only the next pair. LG trails HG by 8 clocks, so HG opens
    # every pair. Around the opening start beat of the third pair: a write completing 2 clocks
    # before its presentation is taken, one 1 clock after it may go either way, and one 4
    # clocks after it waits for the fourth pair.
    width, height = 64, 16
    beats = s.row_beats(width) * height
    s.program(width, height)
    pairs = s.captures(4, height, width, steps=[(0, 2), (2, 0)])

    s.write_at("accept", 5, REG["BLACK_HG"], 80, count=20)
    s.write_at("accept", 3, REG["CTRL"], 0x1, count=40)
    s.write_at("accept", 2, REG["RATIO"], 0x48000, count=beats - 3)
    s.write_at("present", -2, REG["CLIP"], 3000, count=2 * beats)
    s.write_at("present", 1, REG["BLACK_HG"], 90, count=2 * beats)
    s.write_at("present", 4, REG["CTRL"], 0x4, count=2 * beats)
    s.frames(pairs, skew=8)
    s.drain()
    s.check(REG["CTRL"])
    s.check(REG["CLIP"])
    s.check_results()
