from hdr_scenario import LG
from scenario import load_case


def build(s):
    load_case("hdr_throughput_target").build(s, seed=2, late=LG)
