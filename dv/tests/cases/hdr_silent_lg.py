from hdr_scenario import HG, LG, OTHER


def silent(s, stream):
    # The stream sends six rows and three beats of its frame and stops, while the other one
    # sends this frame and the next. Once the other is held by its full ring for PAIR_WINDOW
    # clocks the silent frame is ended and padded, the next pair runs with the silent stream
    # absent, and a later pair is whole again.
    width, height = 64, 16
    s.program(width, height)
    s.pair_window(256)
    pairs = s.captures(3, height, width, steps=[(0, 2), (0, -2)])
    images = {HG: [p[0] for p in pairs], LG: [p[1] for p in pairs]}
    s.frame_on(stream, images[stream][0], stop=(6, 3))
    s.frame_on(OTHER[stream], images[OTHER[stream]][0])
    s.frame_on(OTHER[stream], images[OTHER[stream]][1])
    s.drain()
    s.check_results()
    s.pair(*pairs[2])
    s.drain()
    s.check_results()


def build(s):
    silent(s, LG)
