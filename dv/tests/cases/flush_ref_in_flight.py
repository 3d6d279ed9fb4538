import stn_model as m

OLD_BASES = (0x10000000, 0x10010000)
NEW_BASES = (0x10020000, 0x10030000)
READ_LATENCY = 240


def fixed_memory(s, read_latency):
    # Every ready always high, the R beats of a burst from a fixed latency after its AR on,
    # and each write response in the clock after the burst's last W beat
    s.plusargs.update({"rd_lat_min": read_latency, "rd_lat_max": read_latency, "ar_stall_pct": 0,
                       "aw_stall_pct": 0, "wr_stall_pct": 0, "b_lat_min": 0, "b_lat_max": 0})


def build(s, read_latency=READ_LATENCY):
    width, height = 32, 20
    fixed_memory(s, read_latency)
    s.program(width, height, base0=OLD_BASES[0], base1=OLD_BASES[1])
    frames = s.moving_frames(8, height, width, [(0, 2), (2, 0)], noise=20)

    def new_bases():
        s.write(m.REG_REF_BASE0_LO, NEW_BASES[0])
        s.write(m.REG_REF_BASE1_LO, NEW_BASES[1])

    # The fetch of frame 2's buffer ends after frames 0 to 2 have completed, so the flush of
    # frame 3 follows the last fetched entry closely
    for index, image in enumerate(frames):
        s.frame(image, hooks={8: new_bases} if index == 2 else None)
    s.drain()
    s.check_results()
