from ltm_scenario import identity_cfg


def build(s):
    # T(x) = x - 4 stops, identity remaps and open gain limits: every output pixel is
    # min((p + 8) >> 4, 4095), on a textured HDR scene and on every 16-bit code
    s.measure = ["identity"]
    scenes = s.scenes("scene")
    s.cfg = identity_cfg(256, 128)
    s.program()
    s.frame(scenes.hdr_texture(128, 256, low=4.0, high=65535.0))
    s.set(height=256)
    s.frame(scenes.ramp16(256, 256))
    s.drain()
    s.check_results()
