import stn_model as m


def build(s):
    s.build["MAX_WIDTH"] = 256
    s.build["MAX_HEIGHT"] = 256
    width, height = 256, 16
    s.program(width, height)
    frames = s.moving_frames(4, height, width, [(0, 2), (2, 0)], noise=20)
    s.frame(frames[0])
    s.frame(frames[1])
    s.drain()
    s.check_results()
    # one step past the widest frame is dropped
    s.write(m.REG_GEOMETRY, (height << 16) | (width + 4))
    s.frame(frames[2][:2])
    s.write(m.REG_GEOMETRY, (height << 16) | width)
    s.frame(frames[2])
    s.frame(frames[3])
    s.drain()
    s.check_results()
