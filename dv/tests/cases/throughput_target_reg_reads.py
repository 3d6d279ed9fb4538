def build(s):
    # The throughput target's stream with the status and statistics registers read every 4 to
    # 40 clocks all through it. Ingress ready must still never drop after the first frame's start.
    width, height = 3840, 64
    s.measure = ["ready_drop"]
    s.targets = {"ready_drop": {"max": 0}}
    s.plusargs.update({"watchdog": 400000})
    s.program(width, height)
    s.background_reads(4, 40)
    for image in s.moving_frames(3, height, width, [(0, 2), (2, 0)], noise=20):
        s.frame(image, row_gap=64)
    s.drain()
    s.stop_background_reads()
    s.check_results()
