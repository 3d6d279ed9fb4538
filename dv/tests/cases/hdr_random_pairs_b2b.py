from hdr_scenario import HG, LG

WIDTH, HEIGHT = 512, 16
WINDOW = 260
HOLD_MARGIN = 56                # above the worst ring hold of 24 clocks plus the builder's allowance of 24
LONGEST_SKEW = 420
BLANKING = 700                  # a padded or late frame ends before its stream's next slot
MISSING_BEATS = 12              # most beats a short row lacks, which the input buffer absorbs


def lane_clock(s, stream):
    clock = 0
    for event in s.lanes[stream]:
        if event[0] == "B":
            clock += 1 + event[4]
        elif event[0] == "I":
            clock += event[1]
        elif event[0] == "Z":
            clock = 0
    return clock


def draw_skew(rng):
    # Inside the window or outside it by more than the worst ring hold, never near its end
    magnitude = WINDOW + 3 - HOLD_MARGIN
    if rng.integers(2):
        magnitude = int(rng.integers(WINDOW + 4 + HOLD_MARGIN + 4, LONGEST_SKEW + 1))
    else:
        magnitude = int(rng.integers(0, magnitude - 3))
    return magnitude if rng.integers(2) else -magnitude


def build(s):
    # Pairs in slots of H rows plus blanking, with no drain between them. Every slot starts
    # each stream at a fixed clock of the scripts plus its skew, so a stream delayed by a ring
    # hold stays delayed by at most that hold and never by the sum of several.
    s.program(WIDTH, HEIGHT)
    s.pair_window(WINDOW)
    rng = s.rng("draws")
    count = 42
    pairs = s.captures(count, HEIGHT, WIDTH, steps=[(0, 2), (2, 0), (0, -2), (-2, 0)])
    period = s.rows(HEIGHT) + BLANKING
    for index, (hg, lg) in enumerate(pairs):
        skew = draw_skew(rng)
        offsets = {HG: max(-skew, 0), LG: max(skew, 0)}
        for stream, image in ((HG, hg), (LG, lg)):
            wait = index * period + offsets[stream] - lane_clock(s, stream)
            if wait > 0:
                s.idle(wait, stream)
            draw = rng.integers(100)
            if draw < 8:
                s.idle(s.rows(HEIGHT), stream)
            elif draw < 14:
                # The ingress pads a short row one beat per clock, and a row short by more than
                # the input buffer would hold the source for a time the builder does not model.
                sent = s.row_beats() - int(rng.integers(1, MISSING_BEATS + 1))
                s.frame_on(stream, image, short={int(rng.integers(HEIGHT)): sent})
            elif draw < 20:
                s.frame_on(stream, image, long={int(rng.integers(HEIGHT - 1)): (int(rng.integers(1, 4)), True)})
            elif draw < 26:
                s.frame_on(stream, image, tuser=False)
            else:
                s.frame_on(stream, image)
    s.drain()
    s.check_results()
