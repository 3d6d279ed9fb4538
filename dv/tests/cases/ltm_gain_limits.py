from ltm_scenario import STOP, tone_line


def build(s):
    # A steep tone curve over a wide scene asks for gains beyond +-1 stop in both directions,
    # then GAIN_MIN above GAIN_MAX gives every quad GAIN_MAX
    width, height = 64, 64
    scenes = s.scenes("scene")
    image = scenes.hdr_texture(height, width, low=4.0, high=65000.0)
    s.program(width, height, tone=tone_line(0.25, 7.0), gain_min=-STOP, gain_max=STOP)
    s.frame(image)
    s.drain()
    s.check_results()
    s.set(gain_min=-3 * STOP, gain_max=-2 * STOP)
    s.frame(image)
    s.drain()
    s.check_results()
    s.set(gain_min=2 * STOP, gain_max=-STOP // 2)
    s.frame(image)
    s.drain()
    s.check_results()
