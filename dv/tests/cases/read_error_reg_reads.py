from scenario import load_case


def build(s):
    # the read errors of read_error_mid_frame, with background register reads
    load_case("read_error_mid_frame").build(s, background=(2, 24))
