def build(s):
    # Back-to-back frames at full rate whose first base rows form before the previous frame
    # closes. Every statistic of each frame is read when its frame-done interrupt rises and
    # must be that frame's own. The last frame's interrupt is cleared by its own timed write.
    width, height = 392, 64
    s.program(width, height)
    s.clear_status()
    scenes = s.scenes("scene")
    ranges = [(20.0, 500.0), (2000.0, 60000.0), (40.0, 60000.0), (300.0, 4000.0)]
    s.statistics_at_closes(len(ranges))
    for low, high in ranges:
        s.frame(scenes.hdr_texture(height, width, low=low, high=high))
    s.drain()
    s.check_results(irq=False)
