def build(s):
    s.build["PIXELS_PER_CLOCK"] = 2
    s.plusargs.update({"sink_stall_pct": 20})
    scenes = s.scenes("scene")
    s.program(68, 64)
    for _ in range(2):
        s.frame(scenes.hdr_texture(64, 68))
    s.frame(scenes.hdr_texture(64, 68), short={20: 7})
    s.drain()
    s.check_results()
