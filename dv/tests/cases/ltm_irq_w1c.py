from ltm_scenario import REG


def build(s):
    # Row 3 of every frame ends after 2 of its 16 beats, which raises SHORT_LINE and with it
    # IRQ_STATUS[1] a few clocks after the tlast beat arrives. Each frame gets one W1C write of
    # IRQ_STATUS[1] timed on the presentation of that beat (beat 49 of the frame), one edge later
    # per frame. The bit must end set for a write at or before the raising edge and clear after
    # it, and at least one write must land on it.
    width, height = 64, 64
    s.program(width, height)
    s.write(REG["IRQ_ENABLE"], 2)
    scenes = s.scenes("scene")
    for offset in range(-2, 9):
        s.clear_status()
        s.write_at("present", offset, REG["IRQ_STATUS"], 2, count=49)
        s.frame(scenes.hdr_texture(height, width), short={3: 2})
        s.drain()
        s.check_collision(1)
        s.check_results(irq=False, histogram=False)
    s.check_collision_hits(1)
    s.clear_status()
    s.check_results()
