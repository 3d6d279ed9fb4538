def build(s):
    s.plusargs.update({"rd_lat_min": 10, "rd_lat_max": 200, "sink_stall_pct": 20})
    for width, height, steps in [(16, 8, [(0, 2)]), (20, 10, [(2, 0), (0, -2)]),
                                 (20, 8, [(0, 4)]), (16, 10, [(2, 2)])]:
        s.program(width, height)
        for image in s.moving_frames(3, height, width, steps, noise=16, seed="%dx%d" % (width, height)):
            s.frame(image)
        s.drain()
        s.check_results()
