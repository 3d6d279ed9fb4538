def build(s):
    width, height = 64, 24
    s.program(width, height)
    frames = s.moving_frames(7, height, width, [(0, 2)], noise=20)
    gaps = s.rng("discard gaps")
    s.frame(frames[0])
    # Row 5 runs on without tlast, with input gaps, and the next frame's tuser
    # arrives inside the discard, so the open frame ends early.
    s.frame(frames[1], gap=(30, 3), rng=gaps, long={5: (3, False)}, stop=(6, 0))
    s.frame(frames[2])
    s.drain()
    s.check_results()
    # The last row runs on and its discard ends on tlast.
    s.frame(frames[3], long={height - 1: (2, True)})
    # The first row is one beat long.
    s.frame(frames[4], short={0: 1})
    s.frame(frames[5])
    # At half rate the discard of a long row finds no beat in every other clock.
    s.frame(frames[6], gap=1, long={7: (4, True)})
    s.drain()
    s.check_results()
