import stn_dm_model as dm


def build(s):
    width, height = 64, 16
    s.program(width, height)
    frames = s.color_frames(4, height, width, steps=[(0, 2)])
    s.frame(frames[0])
    s.drain()
    s.check_results()

    # W = 18 is not a multiple of 4, then H = 15 is odd
    s.write(dm.REG_GEOMETRY, (height << 16) | 18)
    s.frame(frames[1][:4])
    s.write(dm.REG_GEOMETRY, (15 << 16) | width)
    s.frame(frames[1][:6])
    s.write(dm.REG_GEOMETRY, (height << 16) | width)
    for image in frames[2:]:
        s.frame(image)
        s.drain()
        s.check_results()
