def build(s):
    # One pair at the widest frame of the build, beyond the default MAX_WIDTH
    s.build["MAX_WIDTH"] = 8192
    width, height = 8192, 8
    s.program(width, height)
    for hg, lg in s.captures(1, height, width):
        s.pair(hg, lg, skew=s.rows(1) // 2)
    s.drain()
    s.check_results()
