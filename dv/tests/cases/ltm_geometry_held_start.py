from ltm_scenario import REG


def build(s, tuser=True):
    # GEOMETRY is written while the next frame's first beat waits at the port behind a full
    # input buffer. The beat is taken after the write, so the frame has the new geometry.
    scenes = s.scenes("scene")
    s.program(68, 64)
    s.pace_sink(150)
    for _ in range(2):
        s.frame(scenes.hdr_texture(64, 68))
    s.write_held(432, REG["GEOMETRY"], (64 << 16) | 64)
    s.pace_sink(0, 932)
    s.frame(scenes.hdr_texture(64, 64), tuser=tuser)
    for _ in range(3):
        s.frame(scenes.hdr_texture(64, 64))
    s.drain()
    s.check_results()
