from hdr_scenario import HG, LG, STREAMS


def build(s):
    # Forty pairs back to back with a random skew of up to PAIR_WINDOW + 40 clocks either way,
    # a lost frame, a short or long row or a missing start of frame now and then in either
    # stream. Rows are wide enough that no stream ever leads by two rows, so no input is held
    # and every start lands on the clock the builder gives it.
    width, height = 256, 8
    window = 80
    s.program(width, height)
    s.pair_window(window)
    rng = s.rng("draws")
    pairs = s.captures(40, height, width, steps=[(0, 2), (2, 0), (0, -2), (-2, 0)])
    delay = {HG: 0, LG: 0}
    for hg, lg in pairs:
        skew = int(rng.integers(-(window + 40), window + 41))
        base = max(delay.values())
        start = {HG: base + max(0, -skew), LG: base + max(0, skew)}
        for stream, image in ((HG, hg), (LG, lg)):
            s.idle(start[stream] - delay[stream] + 1, stream)
            draw = rng.integers(100)
            if draw < 5:
                s.idle(s.rows(height), stream)
            elif draw < 10:
                s.frame_on(stream, image, short={int(rng.integers(height)): int(rng.integers(1, 64))})
            elif draw < 15:
                s.frame_on(stream, image, long={int(rng.integers(height - 1)): (int(rng.integers(1, 4)), True)})
            elif draw < 20:
                s.frame_on(stream, image, tuser=False)
            else:
                s.frame_on(stream, image)
        # both streams end the pair at the same clock, so the next skew is the drawn one
        span = {st: sum(1 + e[4] if e[0] == "B" else e[1] if e[0] == "I" else 0
                        for e in s.lanes[st][s.lanes[st].index(("Z", s.syncs)) + 1:]) for st in STREAMS}
        end = max(span.values())
        for stream in STREAMS:
            if span[stream] < end:
                s.idle(end - span[stream], stream)
        delay = {HG: 0, LG: 0}
    s.drain()
    s.check_results()
