def build(s, background=None):
    width, height = 64, 32
    s.program(width, height)
    # Both rows lie past the speculative fetch depth (2 x RPROXY_ROWS rows),
    # so they are read once the next frame has started, and occurrence 1 is
    # exact. The fetch is never flushed.
    s.inject_read(s.beat_address(0, 20, 2), 1)
    s.inject_read(s.beat_address(1, 30, 5), 1)
    if background:
        s.background_reads(*background)
    for image in s.moving_frames(4, height, width, [(0, 2), (2, 0)], noise=20):
        s.frame(image)
        s.drain()
        s.check_results()
