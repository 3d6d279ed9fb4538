def build(s):
    s.plusargs.update({"sink_stall_pct": 20})
    width, height = 64, 32
    s.program(width, height)
    rng = s.rng("gaps")
    for image in s.moving_frames(3, height, width, [(0, 2), (2, 0)], noise=20):
        s.frame(image, gap=(60, 30), row_gap=150, rng=rng)
    s.drain()
    s.check_results()
