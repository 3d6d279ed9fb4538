def build(s):
    s.build["MAX_READS"] = 2
    s.plusargs.update({"rd_lat_min": 50, "rd_lat_max": 300})
    width, height = 128, 32
    s.program(width, height)
    for image in s.moving_frames(4, height, width, [(2, 2), (0, -2)], noise=20):
        s.frame(image)
    s.drain()
    s.check_results()
