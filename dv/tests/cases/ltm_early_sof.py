def build(s):
    # tuser at beat 5 of row 30, then two good frames
    width, height = 64, 64
    s.program(width, height)
    scenes = s.scenes("scene")
    s.frame(scenes.hdr_texture(height, width), stop=(30, 5))
    s.frame(scenes.hdr_texture(height, width))
    s.drain()
    s.check_results()
    s.frame(scenes.hdr_texture(height, width))
    s.drain()
    s.check_results()
