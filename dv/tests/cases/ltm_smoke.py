from ltm_scenario import REG


def build(s):
    width, height = 64, 64
    s.program(width, height)
    s.check(REG["ID"])
    scenes = s.scenes("scene")
    for _ in range(2):
        s.frame(scenes.hdr_texture(height, width))
    s.drain()
    s.check_results()
