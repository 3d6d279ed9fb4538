import stn_model as m


def build(s):
    width, height = 64, 16
    s.program(width, height)
    frames = s.moving_frames(4, height, width, [(0, 2)], noise=20)
    s.frame(frames[0])
    s.drain()
    s.check_results()

    # W = 18 is not a multiple of 4, then H = 15 is odd
    s.write(m.REG_GEOMETRY, (height << 16) | 18)
    s.frame(frames[1][:4])
    s.write(m.REG_GEOMETRY, (15 << 16) | width)
    s.frame(frames[1][:6])
    s.write(m.REG_GEOMETRY, (height << 16) | width)
    s.frame(frames[2])
    s.drain()
    s.check_results()
    s.frame(frames[3])
    s.drain()
    s.check_results()
