import stn_model as m

TUSER = True


def build(s):
    # A slow sink fills the row ring and the input buffer, so frame 2's first beat waits at the
    # port behind frame 1's last row while GEOMETRY changes. Every beat ahead of it belongs to
    # frame 1, so the write is in frame 2's snapshot, with or without tuser on that beat.
    s.plusargs.update({"sink_stall_pct": 95, "sink_stall_run": 1})
    s.program(68, 32)
    wide = s.moving_frames(2, 32, 68, [(0, 2)], noise=20)
    narrow = s.moving_frames(4, 8, 48, [(0, 2)], noise=20, seed="narrow")
    s.frame(wide[0])
    s.frame(wide[1])
    s.write_held(2, m.REG_GEOMETRY, (8 << 16) | 48)
    s.frame(narrow[0], tuser=TUSER, hooks={1: lambda: s.sink_stalls(0)})
    for image in narrow[1:]:
        s.frame(image)
    s.drain()
    s.check_results()
