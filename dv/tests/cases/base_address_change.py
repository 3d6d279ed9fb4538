import stn_model as m
from scenario import BASE0, BASE1


def build(s):
    width, height = 64, 16
    s.program(width, height)
    frames = s.moving_frames(6, height, width, [(0, 2), (2, 0)], noise=20)
    for index, image in enumerate(frames):
        if index == 2:
            s.write(m.REG_REF_BASE0_LO, BASE0 + 0x20000 + 0xF40)
            s.check(m.REG_REF_BASE0_LO, 0xFFFFFFF0)
        if index == 4:
            s.write(m.REG_REF_BASE1_LO, BASE1 + 0x30000 + 0x7F0)
        s.frame(image)
        s.drain()
        s.check_results()
