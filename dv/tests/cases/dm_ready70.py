def build(s):
    # downstream ready 70% of the clocks at random
    s.plusargs.update({"sink_stall_pct": 30, "sink_seed": 7})
    width, height = 64, 24
    s.program(width, height, phase=2)
    for image in s.color_frames(4, height, width, phase=2, steps=[(2, 0)]):
        s.frame(image)
    s.drain()
    s.check_results()
