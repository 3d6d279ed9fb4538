from scenario import load_case


def build(s):
    # every legal width keeps full rate at P = 2, so the limit is the narrowest, W/P = 32
    s.build["PIXELS_PER_CLOCK"] = 2
    load_case("ltm_line_delay").build(s, width=64)
