import stn_dm_model as dm


def build(s):
    # every phase in turn, with the phase changed between back-to-back frames
    width, height = 48, 16
    s.plusargs.update({"sink_stall_pct": 10})
    s.program(width, height, phase=0)
    for phase in (0, 1, 2, 3, 2, 0, 3, 1):
        s.write(dm.REG_BAYER, phase)
        image = s.color_frames(1, height, width, phase=phase, seed="phase%d" % phase)[0]
        s.frame(image)
    s.drain()
    s.check_results()
