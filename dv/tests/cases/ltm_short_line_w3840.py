def build(s):
    # row 101 of a 3840-wide frame ends at beat 400 of 960
    width, height = 3840, 104
    s.plusargs.update({"watchdog": 400000})
    s.program(width, height)
    scenes = s.scenes("scene")
    s.frame(scenes.hdr_texture(height, width, smooth=6), short={101: 400})
    s.drain()
    s.check_results()
