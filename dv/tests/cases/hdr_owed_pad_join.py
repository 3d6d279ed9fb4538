from hdr_scenario import HG, LG, OTHER, REG


def build(s):
    # As in hdr_owed_pad_late_start, the slow stream is absent from pair B with its frame of A
    # still open, and owes B's padded frame. The fast stream sends one row of B and then starts
    # frame C, which ends B early and opens C. The slow stream's next start follows the last beat
    # of A with no gap and joins C inside its window before the pad of B is given. C is dropped
    # for an illegal R or geometry written after B's snapshot, so the slow stream's frame is
    # dropped with it.
    width, height = 512, 8
    window = 100
    skew = 60
    row_gap = 15
    s.program(width, height)
    s.pair_window(window)
    ratio = s.cfg["ratio"]
    beats = s.row_beats(width)
    pick = {HG: 0, LG: 1}
    bad_ratio = (REG["RATIO"], 0x100001)
    bad_geometry = (REG["GEOMETRY"], (height << 16) | 12)
    runs = ((HG, bad_ratio), (LG, bad_geometry), (HG, bad_geometry), (LG, bad_ratio))
    pairs = s.captures(3 * len(runs) + 1, height, width, steps=[(0, 2), (0, -2)])
    frames = iter(pairs)
    for slow, bad in runs:
        fast = OTHER[slow]
        first, second, third = next(frames), next(frames), next(frames)
        count = (height - 1) * beats + 16 if slow == HG else height * beats + 40
        s.write_at("accept", 2, bad[0], bad[1], count=count)
        s.idle(skew, slow)
        slow_first = first[pick[slow]]
        s.frame_on(slow, slow_first[:height - 1], row_gap=row_gap)
        s.frame_on(slow, slow_first, tuser=False, first_row=height - 1)
        s.frame_on(slow, third[pick[slow]])
        s.frame_on(fast, first[pick[fast]])
        s.frame_on(fast, second[pick[fast]], stop=(1, 0))
        s.frame_on(fast, third[pick[fast]])
        s.drain()
        s.check_results()
        s.write(REG["RATIO"], ratio)
        s.write(REG["GEOMETRY"], (height << 16) | width)
        s.check(REG["RATIO"])
        s.check(REG["GEOMETRY"])
        s.clear_status()

    s.pair(*next(frames), skew=5)
    s.drain()
    s.check_results()
