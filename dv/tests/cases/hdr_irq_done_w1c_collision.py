from hdr_scenario import REG


def build(s):
    # FRAME_DONE is raised the clock after a pair's last output beat is accepted. Each pair
    # gets one W1C write of IRQ_STATUS[0] timed on the acceptance of its last HG beat, one edge
    # later per pair, and the testbench takes the raising edge from the rise of irq_frame_done.
    # The sink is always ready and every pair is drained, so the distance from the last input
    # beat to the raise stays put, and at least one write must land on it.
    width, height = 16, 8
    beats = height * s.row_beats(width)
    s.program(width, height)
    s.irq_enable(1)
    offsets = range(2, 121)
    pairs = s.captures(len(offsets), height, width, steps=[(0, 2), (0, -2)])
    for offset, (hg, lg) in zip(offsets, pairs):
        s.clear_status()
        s.write_at("accept", offset, REG["IRQ_STATUS"], 1, count=beats - 1)
        s.pair(hg, lg)
        s.drain()
        s.check_collision(0)
        s.check_results(irq=False)
    s.check_collision_hits(0)
    s.clear_status()
    s.check_results()
