import stn_hdr_model as hm
from hdr_scenario import HG, LG

SENSOR = {"ratio": 4.0, "read_hg": 2.0, "read_lg": 2.0, "black_hg": 64, "black_lg": 64}


def build(s, seed=1, late=LG):
    # Three 3840 x 64 pairs back to back on both streams with no blanking and downstream always
    # ready. One stream starts a skew after the other, drawn from 0 to one row (W/P clocks)
    # per seed. Neither input tready may drop after reset, and the output must send every row
    # in W/P clocks with no idle clock between its first and last beat.
    width, height = 3840, 64
    s.measure = ["ready_drop", "output_rate"]
    s.targets = {"ready_drop": {"max": 0}, "output_rate": {"idle": 0}, "sensor": SENSOR}
    s.plusargs.update({"sink_stall_pct": 0, "watchdog": 400000})
    sensor = hm.Sensor(**SENSOR)
    s.program(width, height, **sensor.registers())
    row_clocks = width // s.build["PIXELS_PER_CLOCK"]
    skew = int(s.rng("skew%d" % seed).integers(0, row_clocks + 1))
    s.notes.append("%s starts %d clocks after %s" % (late.upper(), skew, HG.upper() if late == LG
                                                    else LG.upper()))
    pairs = s.captures(3, height, width, seed="scene%d" % seed, steps=[(0, 2), (2, 0)],
                       low=50, high=15000)
    s.frames(pairs, skew=skew if late == LG else -skew)
    s.drain()
    s.check_results()
