def build(s):
    # Short rows ending in mid-row at the top (rows 0 and 3), the middle (row 31, an odd row of
    # its quad) and the bottom (rows 62 and 63) of a frame, then a clean frame
    width, height = 64, 64
    s.program(width, height)
    scenes = s.scenes("scene")
    s.frame(scenes.hdr_texture(height, width), short={0: 5, 3: 1})
    s.frame(scenes.hdr_texture(height, width), short={31: 9})
    s.frame(scenes.hdr_texture(height, width), short={62: 3, 63: 14})
    s.drain()
    s.check_results()
    s.frame(scenes.hdr_texture(height, width))
    s.drain()
    s.check_results()
