def build(s):
    s.build["MAX_WIDTH"] = 256
    scenes = s.scenes("scene")
    s.program(256, 64)
    s.frame(scenes.hdr_texture(64, 256))
    # one pixel wider than the build is dropped
    s.set(width=260)
    s.frame(scenes.hdr_texture(64, 260)[:4])
    s.set(width=128)
    s.frame(scenes.hdr_texture(64, 128))
    s.drain()
    s.check_results()
