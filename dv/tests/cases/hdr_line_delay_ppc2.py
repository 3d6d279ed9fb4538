from scenario import load_case


def build(s):
    # The line delay case at two pixels per clock
    s.build["PIXELS_PER_CLOCK"] = 2
    load_case("hdr_line_delay").build(s)
