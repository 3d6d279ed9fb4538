from hdr_scenario import HG, LG, OTHER


def malformed(s, stream, error):
    # The error in a middle row and then in the last row of the given stream, each time with
    # the other stream clean, and a clean pair at the end. An early start of frame is the
    # next frame's tuser, and a missing one follows a drain and then a completed frame.
    width, height = 32, 16
    beats = s.row_beats(width)
    s.program(width, height)
    pairs = s.captures(6, height, width, steps=[(0, 2), (0, -2)])
    images = {HG: [p[0] for p in pairs], LG: [p[1] for p in pairs]}
    phases = {
        "short": [[{"short": {3: 2}}], [{"short": {height - 1: 1}}]],
        "long": [[{"long": {4: (2, True)}}], [{"long": {height - 1: (3, False)}}, {}]],
        "missing": [[{"tuser": False}], [{}, {"tuser": False}]],
        "early": [[{"stop": (5, 3)}, {}], [{"stop": (height - 1, beats - 1)}, {}]],
    }[error] + [[{}]]
    index = 0
    for phase in phases:
        for options in phase:
            s.frame_on(stream, images[stream][index], **options)
            s.frame_on(OTHER[stream], images[OTHER[stream]][index])
            index += 1
        s.drain()
        s.check_results()
        s.clear_status()


def build(s):
    malformed(s, LG, "short")
