def build(s):
    # downstream ready 70% of the clocks at random
    s.plusargs.update({"sink_stall_pct": 30, "sink_seed": 7})
    width, height = 96, 64
    s.program(width, height)
    scenes = s.scenes("scene")
    for _ in range(3):
        s.frame(scenes.hdr_texture(height, width))
    s.drain()
    s.check_results()
