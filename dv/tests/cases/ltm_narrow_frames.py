def build(s):
    # W/P = 16, below the full-rate limit, back to back with no blanking: slower, never stuck
    width, height = 64, 64
    s.program(width, height)
    scenes = s.scenes("scene")
    for _ in range(4):
        s.frame(scenes.hdr_texture(height, width))
    s.drain()
    s.check_results()
