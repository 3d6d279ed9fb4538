def build(s):
    # The smallest frames that the specification runs at full rate: H = 12 and W/P = 40,
    # back to back with no blanking and downstream always ready.
    width, height = 160, 12
    s.measure = ["ready_drop"]
    s.targets = {"ready_drop": {"max": 0}}
    s.plusargs.update({"sink_stall_pct": 0})
    s.program(width, height, phase=2, chroma=True)
    for image in s.color_frames(6, height, width, phase=2, steps=[(0, 2), (2, 0)], noise=20):
        s.frame(image, gap=0, row_gap=0)
    s.drain()
    s.check_results()
