def build(s, background=None):
    # The target's conditions: 64 idle clocks after every row, downstream always
    # ready, read latency 50 to 300 clocks and writes stalled 30% (the defaults).
    width, height = 3840, 64
    s.measure = ["ready_drop"]
    s.targets = {"ready_drop": {"max": 0}}
    s.plusargs.update({"watchdog": 400000})
    s.program(width, height)
    if background:
        s.background_reads(*background)
    for image in s.moving_frames(3, height, width, [(0, 2), (2, 0)], noise=20):
        s.frame(image, row_gap=64)
    s.drain()
    if background:
        s.stop_background_reads()
    s.check_results()
