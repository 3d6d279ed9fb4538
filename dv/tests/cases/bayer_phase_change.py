import stn_model as m


def build(s):
    width, height = 64, 16
    s.program(width, height, phase=0)
    frames = s.moving_frames(6, height, width, [(0, 2)], noise=20)
    for index, image in enumerate(frames):
        if index == 2:
            s.write(m.REG_BAYER, 2)
        if index == 4:
            s.write(m.REG_BAYER, 3)
        s.frame(image)
        s.drain()
        s.check_results()
