import stn_dm_model as dm


def build(s):
    # Row 3 of every frame ends after 2 of its 4 beats, which raises SHORT_LINE and with it
    # IRQ_STATUS[1] a few clocks after the tlast beat arrives. Each frame gets one W1C write of
    # IRQ_STATUS[1] timed on the presentation of that beat (beat 13 of the frame), one edge later
    # per frame, and the testbench takes the raising edge from the rise of irq_error. The bit
    # must end set for a write at or before that edge and clear after it, and at least one write
    # must land on it.
    width, height = 16, 8
    s.program(width, height)
    s.write(dm.REG_IRQ_ENABLE, 2)
    offsets = range(-2, 21)
    frames = s.color_frames(len(offsets), height, width, steps=[(0, 2), (0, -2)])
    for offset, image in zip(offsets, frames):
        s.clear_status()
        s.write_at("present", offset, dm.REG_IRQ_STATUS, 2, count=13)
        s.frame(image, short={3: 2})
        s.drain()
        s.check_collision(1)
        s.check_results(irq=False)
    s.check_collision_hits(1)
    s.clear_status()
    s.check_results()
