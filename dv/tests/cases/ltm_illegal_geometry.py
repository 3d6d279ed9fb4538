from ltm_scenario import REG


def build(s):
    width, height = 64, 64
    s.program(width, height)
    scenes = s.scenes("scene")
    frames = [scenes.hdr_texture(height, width) for _ in range(4)]
    s.frame(frames[0])
    s.drain()
    s.check_results()

    # W = 60 is below the minimum, then H = 65 is odd; both frames are dropped
    s.write(REG["GEOMETRY"], (height << 16) | 60)
    s.frame(frames[1][:6, :60])
    s.write(REG["GEOMETRY"], (65 << 16) | width)
    s.frame(frames[1][:9])
    s.write(REG["GEOMETRY"], (height << 16) | width)
    for image in frames[2:]:
        s.frame(image)
        s.drain()
        s.check_results()
