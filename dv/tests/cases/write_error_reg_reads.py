from scenario import load_case


def build(s):
    # the write errors of write_error, with background register reads
    load_case("write_error").build(s, background=(2, 24))
