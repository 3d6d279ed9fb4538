def build(s):
    width, height = 64, 64
    s.program(width, height)
    scenes = s.scenes("scene")
    s.frame(scenes.hdr_texture(height, width))
    s.frame(scenes.hdr_texture(height, width), tuser=False)
    s.frame(scenes.hdr_texture(height, width))
    s.drain()
    s.check_results()
