from ltm_scenario import detail_knee, identity_detail, tone_line


def build(s):
    # 64 x 64 frames back to back, each with its own tone curve and remaps
    width, height = 64, 64
    scenes = s.scenes("scene")
    curves = [(tone_line(0.5, 4.0), detail_knee(1.0, 0.5)),
              (tone_line(0.75, 1.0), identity_detail()),
              (tone_line(0.25, 6.0), detail_knee(0.5, 0.0))]
    for tone, detail in curves:
        s.program(width, height, tone=tone, detail0=detail, detail1=detail, detail2=detail)
        s.frame(scenes.hdr_texture(height, width))
    s.drain()
    s.check_results()
