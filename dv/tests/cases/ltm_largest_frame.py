def build(s):
    # MAX_WIDTH x MAX_HEIGHT on the narrow build, 256 x 4096
    s.build["MAX_WIDTH"] = 256
    width, height = 256, 4096
    s.plusargs.update({"watchdog": 400000})
    s.program(width, height)
    s.frame(s.scenes("scene").hdr_texture(height, width, smooth=8))
    s.drain()
    s.check_results()
