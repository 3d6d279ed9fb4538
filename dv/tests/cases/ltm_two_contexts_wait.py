def build(s):
    # At W/P = 16 the third frame's start comes before the first frame closes, so it waits for
    # a context; a slow sink lengthens the wait
    s.plusargs.update({"sink_stall_pct": 30, "sink_seed": 5})
    width, height = 64, 64
    s.program(width, height)
    scenes = s.scenes("scene")
    for _ in range(5):
        s.frame(scenes.hdr_texture(height, width))
    s.drain()
    s.check_results()
