def build(s):
    # Three 3840 x 128 frames back to back with no blanking and downstream always ready:
    # s_axis_tready never drops after reset and the output sends every row in W/P clocks with no
    # idle clock between its first and last beat
    width, height = 3840, 128
    s.measure = ["ready_drop", "output_rate"]
    s.targets = {"ready_drop": {"max": 0}, "output_rate": {"idle": 0}}
    s.plusargs.update({"sink_stall_pct": 0, "watchdog": 400000})
    s.program(width, height)
    scenes = s.scenes("scene")
    for _ in range(3):
        s.frame(scenes.hdr_texture(height, width, smooth=6))
    s.drain()
    s.check_results()
