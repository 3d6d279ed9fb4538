import numpy as np


def build(s):
    # weights summing to 4 x 511 and pixels near full scale saturate Y at 2^24 - 1
    width, height = 64, 64
    s.program(width, height, w00=511, w01=511, w10=511, w11=511)
    image = s.scenes("scene").hdr_texture(height, width, low=1000.0, high=65535.0)
    image[20:40, 20:40] = 65535
    s.frame(image)
    s.set(w00=300, w01=0, w10=0, w11=0)
    s.frame(np.full((height, width), 65535, dtype=np.int64))
    s.drain()
    s.check_results()
