def build(s):
    width, height = 64, 32
    s.program(width, height)
    # Both rows are read first by the fetch for the next frame, which is
    # never flushed, so occurrence 1 is exact.
    s.inject_read(s.beat_address(0, 13, 2), 1)
    s.inject_read(s.beat_address(1, 30, 5), 1)
    for image in s.moving_frames(4, height, width, [(0, 2), (2, 0)], noise=20):
        s.frame(image)
        s.drain()
        s.check_results()
