import stn_model as m


def build(s):
    width = 28
    s.program(width, 32)
    tall, short = s.moving_frames(2, 32, width, [(0, 2)], noise=20)
    row_beats = width // s.build["PIXELS_PER_CLOCK"]

    # geometry of the next frame, written four rows into a frame that starts without tuser
    s.write_at("accept", 2, m.REG_GEOMETRY, (16 << 16) | width, count=4 * row_beats)
    s.frame(tall, tuser=False)
    s.drain()
    s.check_results()

    s.frame(short[:16])
    s.drain()
    s.check_results()
