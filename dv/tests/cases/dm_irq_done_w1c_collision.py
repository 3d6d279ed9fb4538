import stn_dm_model as dm


def build(s):
    # FRAME_DONE is raised the clock after the frame's last output beat is accepted, which is
    # sooner than an access timed on that beat can complete. Each frame instead gets one W1C
    # write of IRQ_STATUS[0] timed on the acceptance of its last input beat, one edge later per
    # frame, and the testbench takes the raising edge from the rise of irq_frame_done. The sink
    # is always ready and every frame is drained, so the distance from the last input beat to
    # the raise stays put. The bit must end set for a write at or before that edge and clear
    # after it, and at least one write must land on it.
    width, height = 16, 8
    beats = width * height // s.build["PIXELS_PER_CLOCK"]
    s.program(width, height)
    s.write(dm.REG_IRQ_ENABLE, 1)
    offsets = range(2, 301)
    frames = s.color_frames(len(offsets), height, width, steps=[(0, 2), (0, -2)])
    for offset, image in zip(offsets, frames):
        s.clear_status()
        s.write_at("accept", offset, dm.REG_IRQ_STATUS, 1, count=beats - 1)
        s.frame(image)
        s.drain()
        s.check_collision(0)
        s.check_results(irq=False)
    s.check_collision_hits(0)
    s.clear_status()
    s.check_results()
