import stn_model as m


def build(s):
    # FRAME_DONE is raised when the mean is written, at most 48 clocks after the frame completes,
    # so no exact edge is known. Each frame gets one W1C write of IRQ_STATUS[0], moved one edge
    # further from the last output beat per frame, and the testbench takes the raising edge from
    # the rise of irq_frame_done. The bit must end set for a write at or before that edge and
    # clear after it, and at least one write must land on it. The write channel has no stalls and
    # a fixed response latency, so the distance from the last output beat to the raise stays put.
    s.plusargs.update({"wr_stall_pct": 0, "aw_stall_pct": 0, "b_lat_min": 4, "b_lat_max": 4})
    width, height = 16, 8
    s.program(width, height)
    s.write(m.REG_IRQ_ENABLE, 1)
    offsets = range(30, 101)
    frames = s.moving_frames(len(offsets), height, width, [(0, 2), (0, -2)], noise=20)
    for offset, image in zip(offsets, frames):
        s.clear_status()
        s.write_at("out_end", offset, m.REG_IRQ_STATUS, 1)
        s.frame(image)
        s.drain()
        s.check_collision(0)
        s.check_results(irq=False)
    s.check_collision_hits(0)
    s.clear_status()
    s.check_results()
