IRQ_ENABLE = 0x034


def build(s, background=None):
    width, height = 64, 32
    # The write address channel stalls too, and both interrupts are enabled, so
    # the error and frame-done outputs follow their status bits.
    s.plusargs.update({"aw_stall_pct": 30})
    s.program(width, height)
    s.write(IRQ_ENABLE, 0x3)
    # Frame 1 writes buffer 1 once and frame 2 writes buffer 0 for the
    # second time; writes are never speculative.
    s.inject_write(s.beat_address(1, 20, 0), 1)
    s.inject_write(s.beat_address(0, 5, 3), 2)
    if background:
        s.background_reads(*background)
    for image in s.moving_frames(4, height, width, [(0, 2), (-2, 0)], noise=20):
        s.frame(image)
        s.drain()
        s.check_results()
    # Write one to clear leaves every status bit and both interrupts low.
    s.clear_status()
    s.check_results()
