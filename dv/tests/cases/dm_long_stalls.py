def build(s):
    # downstream stalls of up to 60 clocks, 40% of the time, long enough to fill the output FIFO
    s.plusargs.update({"sink_stall_pct": 40, "sink_stall_run": 60, "sink_seed": 11})
    width, height = 64, 16
    s.program(width, height, phase=3, chroma=True)
    for image in s.color_frames(3, height, width, phase=3, steps=[(0, 2)]):
        s.frame(image, gap=0, row_gap=0)
    s.drain()
    s.check_results()
