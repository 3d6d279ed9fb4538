from hdr_scenario import HG, LG, OTHER, REG


def build(s):
    # The slow stream joins pair A late and blanks 15 clocks after each row, so its frame of A
    # is still open when the fast stream's next frame opens pair B and B's window ends. The slow
    # stream is absent from B and owes B's padded frame, to start after its open frame. Its
    # next start beat follows the last beat of A with no gap, so its request comes before that
    # pad begins, and it is a late partner of B. The same again with the slow stream's request
    # meeting an illegal R and an illegal geometry in the registers.
    width, height = 512, 8
    window = 100
    skew = 60
    row_gap = 15
    s.program(width, height)
    s.pair_window(window)
    legal = {"ratio": s.cfg["ratio"]}
    beats = s.row_beats(width)
    pairs = s.captures(13, height, width, steps=[(0, 2), (0, -2)])
    frames = iter(pairs)
    for slow, bad in ((HG, None), (LG, None), (HG, {"ratio": 0x100001}), (LG, {"width": 12})):
        fast = OTHER[slow]
        first, second, late = next(frames), next(frames), next(frames)
        pick = {HG: 0, LG: 1}
        if bad:
            # after B's snapshot, before the slow stream's late request
            key, value = next(iter(bad.items()))
            register = REG["RATIO"] if key == "ratio" else REG["GEOMETRY"]
            data = value if key == "ratio" else (height << 16) | value
            count = (height - 1) * beats + 16 if slow == HG else height * beats + 40
            s.write_at("accept", 2, register, data, count=count)
        s.idle(skew, slow)
        slow_first = first[pick[slow]]
        s.frame_on(slow, slow_first[:height - 1], row_gap=row_gap)
        s.frame_on(slow, slow_first, tuser=False, first_row=height - 1)
        s.frame_on(slow, late[pick[slow]])
        s.frame_on(fast, first[pick[fast]])
        s.frame_on(fast, second[pick[fast]])
        s.drain()
        s.check_results()
        if bad:
            s.write(REG["RATIO"], legal["ratio"])
            s.write(REG["GEOMETRY"], (height << 16) | width)
            s.check(REG["RATIO"])
            s.check(REG["GEOMETRY"])
        s.clear_status()

    s.pair(*next(frames), skew=5)
    s.drain()
    s.check_results()
