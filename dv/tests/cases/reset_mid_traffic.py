import stn_model as m


def build(s):
    s.plusargs.update({"rd_lat_min": 100, "rd_lat_max": 400, "wr_stall_pct": 50,
                       "b_lat_min": 20, "b_lat_max": 80})
    width, height = 64, 32
    s.program(width, height)
    frames = s.moving_frames(8, height, width, [(0, 2), (2, 0)], noise=20)
    s.frame(frames[0])
    s.frame(frames[1])
    s.frame(frames[2], stop=(20, 7))
    s.reset(3)

    # an APB access in the first cycle after reset
    s.check(m.REG_ID)
    s.check(m.REG_CTRL)
    s.check(m.REG_GEOMETRY)
    s.program(width, height)
    s.frame(frames[3])
    s.frame(frames[4])
    s.frame(frames[5], stop=(25, 2))
    s.reset(2)

    # a stream beat in the first cycle after reset meets the reset geometry
    # and its frame is dropped
    s.frame(frames[5][:4])
    s.program(width, height)
    s.frame(frames[6])
    s.frame(frames[7])
    s.drain()
    s.check_results()
