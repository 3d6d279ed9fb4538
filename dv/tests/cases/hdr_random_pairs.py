from hdr_scenario import HG, LG


def build(s):
    # Forty pairs, each drained, with a random skew of up to PAIR_WINDOW + 40 clocks either
    # way and now and then a lost frame, a short or long row or a missing start of frame in
    # either stream. Rows are wide enough that no stream leads the other, or its padding, by
    # two rows, and each pair starts from empty buffers, so every start lands on the clock the
    # builder gives it.
    width, height = 256, 8
    window = 80
    s.program(width, height)
    s.pair_window(window)
    rng = s.rng("draws")
    pairs = s.captures(40, height, width, steps=[(0, 2), (2, 0), (0, -2), (-2, 0)])
    for hg, lg in pairs:
        skew = int(rng.integers(-(window + 40), window + 41))
        s.pair(None, None, skew=skew)
        for stream, image in ((HG, hg), (LG, lg)):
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
        s.drain()
        s.check_results()
        s.clear_status()
