def build(s):
    width, height = 64, 32
    s.program(width, height)
    # the read errors of read_error_mid_frame, with background register reads
    s.inject_read(s.beat_address(0, 20, 2), 1)
    s.inject_read(s.beat_address(1, 30, 5), 1)
    s.background_reads(2, 24)
    for image in s.moving_frames(4, height, width, [(0, 2), (2, 0)], noise=20):
        s.frame(image)
        s.drain()
        s.check_results()
