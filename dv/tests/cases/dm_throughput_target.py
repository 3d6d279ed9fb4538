def build(s, background=None):
    # 3840 x 64 frames back to back with no horizontal or vertical blanking and downstream
    # always ready: s_axis_tready must never drop after reset.
    width, height = 3840, 64
    s.measure = ["ready_drop"]
    s.targets = {"ready_drop": {"max": 0}}
    s.plusargs.update({"sink_stall_pct": 0, "watchdog": 400000})
    s.program(width, height, phase=0, chroma=True)
    if background:
        s.background_reads(*background)
    for image in s.color_frames(3, height, width, steps=[(0, 2), (2, 0)], noise=20):
        s.frame(image, gap=0, row_gap=0)
    s.drain()
    if background:
        s.stop_background_reads()
    s.check_results()
