def build(s):
    # W = 100 gives 50, 25, 13 and 7 columns at levels 0 to 3. H = 1080 gives 540, 270, 135 and
    # 68 rows, and H = 226 gives 113, 57, 29 and 15, odd at every reduced level.
    scenes = s.scenes("scene")
    for width, height in ((100, 1080), (100, 226)):
        s.program(width, height)
        s.frame(scenes.hdr_texture(height, width, smooth=4))
    s.drain()
    s.check_results()
