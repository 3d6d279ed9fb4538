from ltm_scenario import detail_knee, identity_detail, tone_line


def build(s):
    # back-to-back frames of different geometry, luma weights and tables, with no drain
    scenes = s.scenes("scene")
    settings = [(64, 64, {}),
                (96, 80, {"w00": 100, "w01": 50, "w10": 50, "w11": 56, "tone": tone_line(0.6, 3.0)}),
                (128, 66, {"detail0": identity_detail(), "detail1": detail_knee(0.25, 0.5)}),
                (64, 70, {"tone": tone_line(0.3, 6.0), "gain_min": -2048, "gain_max": 4096})]
    for width, height, fields in settings:
        s.program(width, height, **fields)
        s.frame(scenes.hdr_texture(height, width))
    s.drain()
    s.check_results()
