import stn_hdr_model as hm
from hdr_scenario import HG

SENSOR = {"ratio": 4.0, "read_hg": 2.0, "read_lg": 2.0, "black_hg": 64, "black_lg": 64}


def build(s):
    # Pairs back to back at the full-rate limits, H = 8 and W/P = 21, with no blanking and
    # downstream always ready. Neither input tready may drop after reset, and the output must
    # send every row in W/P clocks with no idle clock between its first and last beat.
    height = 8
    width = 21 * s.build["PIXELS_PER_CLOCK"]
    s.measure = ["ready_drop", "output_rate"]
    s.targets = {"ready_drop": {"max": 0}, "output_rate": {"idle": 0}, "sensor": SENSOR}
    s.plusargs.update({"sink_stall_pct": 0})
    sensor = hm.Sensor(**SENSOR)
    s.program(width, height, **sensor.registers())
    pairs = s.captures(12, height, width, seed="scene", steps=[(0, 2), (0, -2)], low=50, high=15000)
    s.frames(pairs)
    s.drain()
    s.check_results()
