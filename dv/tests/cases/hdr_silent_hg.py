from scenario import load_case


def build(s):
    load_case("hdr_silent_lg").silent(s, "hg")
