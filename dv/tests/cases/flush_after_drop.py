import stn_model as m
from scenario import load_case


def run(s, width, height, change, seed):
    # Three frames, a frame dropped for an odd height, then the reconfiguring frame
    s.program(width, height)
    frames = s.moving_frames(7, height, width, [(0, 2), (2, 0)], noise=20, seed=seed)
    for image in frames[:3]:
        s.frame(image)
    s.write(m.REG_GEOMETRY, ((height - 1) << 16) | width)
    s.frame(frames[3][:4])
    s.write(m.REG_GEOMETRY, (height << 16) | width)
    change()
    return frames[3:]


def build(s):
    width, height, wider = 32, 20, 40
    first = load_case("flush_ref_in_flight")
    first.fixed_memory(s, first.READ_LATENCY)

    # New Bayer phase
    for image in run(s, width, height, lambda: s.write(m.REG_BAYER, 1), "phase"):
        s.frame(image)
    s.drain()
    s.check_results()

    # New width, after a reset so that the flush meets the same fetch timing
    s.reset()
    wide = s.moving_frames(4, height, wider, [(2, 0)], noise=20, seed="wide")
    run(s, width, height, lambda: s.write(m.REG_GEOMETRY, (height << 16) | wider), "geometry")
    for image in wide:
        s.frame(image)
    s.drain()
    s.check_results()
