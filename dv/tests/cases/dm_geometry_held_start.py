import stn_dm_model as dm


def build(s, tuser=True):
    # GEOMETRY is written while the next frame's first beat waits at the port behind a full
    # input buffer. The beat is taken after the write, so the frame has the new geometry.
    s.program(68, 32, chroma=True)
    s.pace_sink(150)
    for image in s.color_frames(2, 32, 68, seed="before"):
        s.frame(image)
    frames = s.color_frames(4, 8, 48, seed="after")
    s.write_held(432, dm.REG_GEOMETRY, (8 << 16) | 48)
    s.pace_sink(0, 932)
    s.frame(frames[0], tuser=tuser)
    for image in frames[1:]:
        s.frame(image)
    s.drain()
    s.check_results()
