def build(s):
    s.plusargs.update({"rd_lat_min": 20, "rd_lat_max": 400, "wr_stall_pct": 40,
                       "b_lat_min": 1, "b_lat_max": 60, "sink_stall_pct": 30})
    width, height = 128, 32
    s.program(width, height)
    steps = [(0, 2), (2, 0), (-2, 2), (0, -4), (4, 4)]
    frames = s.moving_frames(6, height, width, steps, noise=20)
    rng = s.rng("gaps")
    for index, image in enumerate(frames):
        gap = (20, 3) if index % 2 else 0
        s.frame(image, gap=gap, rng=rng)
    s.drain()
    s.check_results()
