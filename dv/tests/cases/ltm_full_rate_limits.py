def build(s):
    # W/P = 98 at P = 4 (W = 392, levels of 196, 98, 49 and 25 columns) and H = 70 (35, 18, 9
    # and 5 rows), three frames back to back with no blanking and downstream always ready
    width, height = 392, 70
    s.measure = ["ready_drop", "output_rate"]
    s.targets = {"ready_drop": {"max": 0}, "output_rate": {"idle": 0}}
    s.program(width, height)
    scenes = s.scenes("scene")
    for _ in range(3):
        s.frame(scenes.hdr_texture(height, width))
    s.drain()
    s.check_results()
