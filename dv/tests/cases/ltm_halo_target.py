from ltm_scenario import detail_knee, identity_detail, tone_line


def build(s):
    # An 8-stop step (200 to 51200 DN) under T of slope 1/2, once with remaps compressing
    # details above one stop and once with identity remaps. The overshoot beside the step with
    # the first must be at most half that with the second. The tone curve keeps the bright side
    # and its overshoot below 4095.
    width, height, edge = 512, 128, 256
    s.measure = ["halo"]
    s.targets = {"halo": {"edge": edge, "compressed": 0, "identity": 1, "ratio": 0.5}}
    image = s.scenes("scene").step(height, width, edge, 200, 51200)
    knee = detail_knee(1.0, 0.25)
    s.program(width, height, tone=tone_line(0.5, 2.0), detail0=knee, detail1=knee, detail2=knee)
    s.frame(image)
    s.set(detail0=identity_detail(), detail1=identity_detail(), detail2=identity_detail())
    s.frame(image)
    s.drain()
    s.check_results()
