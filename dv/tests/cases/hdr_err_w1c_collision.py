from hdr_scenario import HG, LG, REG, err_bit


def build(s):
    # A late partner's PAIR_MISSED shows in ERR_STATUS with its skip answer. Each pair gets one
    # W1C write of that bit timed on the late start beat, one edge later per pair, so one write
    # lands in the raising cycle. The model gives the outcome: the bit ends set for a write at
    # or before the raise and clear after it. The expiry of the pair sets the same bit earlier,
    # and every write clears that.
    width, height = 128, 8
    window = 32
    late = window + 13
    s.program(width, height)
    s.pair_window(window)
    offsets = range(-1, 5)
    pairs = s.captures(2 * len(offsets), height, width, steps=[(0, 2), (0, -2)])
    frames = iter(pairs)
    for stream in (HG, LG):
        for offset in offsets:
            hg, lg = next(frames)
            s.clear_status()
            # the HG beat presented with LG's late start beat when LG is late
            count = 0 if stream == HG else late
            s.write_at("present", offset, REG["ERR_STATUS"], err_bit(stream, "PAIR_MISSED"), count=count)
            s.pair(hg, lg, skew=-late if stream == HG else late)
            s.drain()
            s.check_results()
