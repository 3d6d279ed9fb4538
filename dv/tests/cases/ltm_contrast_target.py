import numpy as np

from ltm_scenario import identity_detail, tone_line


def build(s):
    # Two regions 10 stops apart (means 60 and 61440 DN) with +-10% texture at 4 to 16 px,
    # T of slope 1/2 and identity remaps. The interior contrast of each region must stay
    # within 15% of the input's and the ratio of the region means within 10% of 2^5.
    width, height, boundary = 512, 256, 256
    s.measure = ["local_contrast"]
    s.targets = {"local_contrast": {"frame": 0, "boundary": boundary, "contrast": 0.15,
                                    "ratio": 32.0, "ratio_error": 0.10}}
    s.program(width, height, tone=tone_line(0.5, 3.5), detail0=identity_detail(),
              detail1=identity_detail(), detail2=identity_detail())
    texture = s.scenes("texture").fine_texture(height, width, depth=0.1)
    level = np.where(np.arange(width)[None, :] < boundary, 60.0, 61440.0)
    s.frame(np.clip(np.round(level * texture), 0, 65535).astype(np.int64))
    s.drain()
    s.check_results()
