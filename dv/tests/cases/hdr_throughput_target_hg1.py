from hdr_scenario import HG
from scenario import load_case


def build(s):
    load_case("hdr_throughput_target").build(s, seed=1, late=HG)
