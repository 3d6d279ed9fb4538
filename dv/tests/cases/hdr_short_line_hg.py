from scenario import load_case


def build(s):
    load_case("hdr_short_line_lg").malformed(s, "hg", "short")
