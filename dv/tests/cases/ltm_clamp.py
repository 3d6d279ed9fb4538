from ltm_scenario import tone_line


def build(s):
    # bright pixels given a positive gain pass 4095 and are clamped
    width, height = 64, 64
    s.program(width, height, tone=tone_line(1.0, -2.0))
    s.frame(s.scenes("scene").hdr_texture(height, width, low=2000.0, high=60000.0))
    s.drain()
    s.check_results()
