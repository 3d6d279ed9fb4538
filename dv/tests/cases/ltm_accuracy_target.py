from ltm_scenario import detail_knee, tone_line


def build(s):
    # a compressive tone curve and detail remaps against the floating-point model
    s.measure = ["accuracy"]
    s.targets = {"accuracy": {"mae": 0.5, "max": 2}}
    scenes = s.scenes("scene")
    s.program(256, 128, tone=tone_line(0.5, 3.5), detail0=detail_knee(1.0, 0.5),
              detail1=detail_knee(0.75, 0.25), detail2=detail_knee(1.5, 0.75))
    s.frame(scenes.hdr_texture(128, 256, low=10.0, high=60000.0))
    s.frame(scenes.hdr_texture(128, 256, low=100.0, high=30000.0, smooth=1))
    s.drain()
    s.check_results()
