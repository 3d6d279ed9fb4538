from scenario import load_case


def build(s):
    # The throughput target's stream with the status and statistics registers read every 4 to
    # 40 clocks all through it. Ingress ready must still never drop after the first frame's start.
    load_case("dm_throughput_target").build(s, background=(4, 40))
