from hdr_scenario import HG, LG, REG


def build(s):
    # Row 3 of every HG frame ends after 2 of its 4 beats, which raises SHORT_LINE and with it
    # IRQ_STATUS[1] a few clocks after the tlast beat arrives. Each pair gets one W1C write of
    # IRQ_STATUS[1] timed on the presentation of that beat (HG beat 13), one edge later per
    # pair. The bit must end set for a write at or before the raise and clear after it.
    width, height = 16, 8
    s.program(width, height)
    s.irq_enable(2)
    offsets = range(-2, 25)
    pairs = s.captures(len(offsets), height, width, steps=[(0, 2), (0, -2)])
    for offset, (hg, lg) in zip(offsets, pairs):
        s.clear_status()
        s.write_at("present", offset, REG["IRQ_STATUS"], 2, count=13)
        s.frame_on(HG, hg, short={3: 2})
        s.frame_on(LG, lg)
        s.drain()
        s.check_collision(1)
        s.check_results(irq=False)
    s.check_collision_hits(1)
    s.clear_status()
    s.check_results()
