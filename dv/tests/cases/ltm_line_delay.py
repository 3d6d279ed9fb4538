from ltm_scenario import LINE_LAT, LINE_ROWS


def build(s, width=392):
    # Three frames back to back with no blanking at the full-rate width limit and downstream
    # always ready. Output row r starts after input row min(r + 61, H - 1), and for r <= H - 62
    # exactly 32 + q clocks after the last beat of input row r + 61. The source leaves no gap
    # after a start beat, so every frame keeps its frame start wait, q = 4.
    height = 64
    s.measure = ["line_delay", "ready_drop", "output_rate"]
    s.targets = {"line_delay": {"rows": LINE_ROWS, "after_min": 1, "latency": LINE_LAT},
                 "ready_drop": {"max": 0}, "output_rate": {"idle": 0}}
    s.program(width, height)
    scenes = s.scenes("scene")
    for _ in range(3):
        s.frame(scenes.hdr_texture(height, width))
    s.drain()
    s.check_results()
