def build(s):
    # Three 256 x 24 frames back to back with no blanking and downstream always ready. Every
    # output row must wait for input row min(r + 7, H - 1), and in unstalled flow an interior
    # output row leaves a fixed delay after its own input row, 10 rows of 64 clocks and 61 clocks.
    width, height = 256, 24
    s.measure = ["line_delay", "ready_drop"]
    s.targets = {"line_delay": {"after_min": 1, "delay": 701}, "ready_drop": {"max": 0}}
    s.plusargs.update({"sink_stall_pct": 0})
    s.program(width, height, phase=0, chroma=True)
    for image in s.color_frames(3, height, width, steps=[(0, 2), (2, 0)], noise=20):
        s.frame(image, gap=0, row_gap=0)
    s.drain()
    s.check_results()
