def build(s):
    s.build["MAX_WIDTH"] = 8192
    s.plusargs.update({"watchdog": 400000})
    s.program(8192, 64)
    s.frame(s.scenes("scene").hdr_texture(64, 8192, smooth=6))
    s.drain()
    s.check_results()
