import stn_hdr_model as hm

SENSOR = {"ratio": 4.0, "read_hg": 2.0, "read_lg": 2.0, "black_hg": 64, "black_lg": 64}


def build(s):
    # Three 256 x 24 pairs back to back with no blanking, LG 7 clocks after HG and downstream
    # always ready. Every output row r must start after input row min(r + 3, H - 1) of both
    # streams, and for r <= H - 4 exactly 3 W/P + 38 + q clocks after the last beat of input
    # row r of the later stream. LG joins every pair and has no gap, so its beats stay queued
    # behind its first start beat for the join's frame start wait, q = 2.
    width, height = 256, 24
    row_clocks = width // s.build["PIXELS_PER_CLOCK"]
    s.measure = ["line_delay", "ready_drop"]
    s.targets = {"line_delay": {"after_min": 1, "delay": 3 * row_clocks + 38 + 2}, "ready_drop": {"max": 0}}
    s.plusargs.update({"sink_stall_pct": 0})
    s.program(width, height, **hm.Sensor(**SENSOR).registers())
    s.frames(s.captures(3, height, width, steps=[(0, 2), (2, 0)], low=50, high=15000), skew=7)
    s.drain()
    s.check_results()
