def build(s):
    # Downstream stalls of up to 400 clocks, 60% of the time: the output cell and the raw ring
    # fill and hold the input for many rows, and nothing is lost
    s.plusargs.update({"sink_stall_pct": 60, "sink_stall_run": 400, "sink_seed": 11, "watchdog": 400000})
    width, height = 128, 80
    s.program(width, height)
    scenes = s.scenes("scene")
    for _ in range(3):
        s.frame(scenes.hdr_texture(height, width))
    s.drain()
    s.check_results()
