IRQ_ENABLE = 0x034


def build(s):
    width, height = 64, 32
    # the write errors of write_error, with background register reads
    s.plusargs.update({"aw_stall_pct": 30})
    s.program(width, height)
    s.write(IRQ_ENABLE, 0x3)
    s.inject_write(s.beat_address(1, 20, 0), 1)
    s.inject_write(s.beat_address(0, 5, 3), 2)
    s.background_reads(2, 24)
    for image in s.moving_frames(4, height, width, [(0, 2), (-2, 0)], noise=20):
        s.frame(image)
        s.drain()
        s.check_results()
    s.clear_status()
    s.check_results()
