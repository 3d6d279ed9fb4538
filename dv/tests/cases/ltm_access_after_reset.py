from ltm_scenario import REG


def build(s):
    # An access in the first cycle after each reset: a write, then its read back, each reset
    # followed by a frame that must use the new registers
    width, height = 64, 64
    scenes = s.scenes("scene")
    for cycles in (1, 2, 5):
        s.reset(cycles)
        s.write(REG["GEOMETRY"], (height << 16) | width)
        s.check(REG["GEOMETRY"])
        s.check(REG["ID"])
        s.program(width, height)
        s.frame(scenes.hdr_texture(height, width))
        s.drain()
        s.check_results()
