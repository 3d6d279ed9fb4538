from ltm_scenario import detail_knee


def build(s):
    # Every T knot at -32 stops puts G'3 on the floor of G', so each collapse level clamps the
    # negative Laplacians below it, then the same frame with every knot at the ceiling
    width, height = 64, 64
    floor, ceiling = -(1 << 17), (1 << 17) - 1
    image = s.scenes("scene").hdr_texture(height, width, low=4.0, high=60000.0)
    s.program(width, height, tone=[floor] * 33, detail0=detail_knee(0.5, 2.0))
    s.frame(image)
    s.drain()
    s.check_results()
    s.set(tone=[ceiling] * 33)
    s.frame(image)
    s.drain()
    s.check_results()
