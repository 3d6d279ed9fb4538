from ltm_scenario import REG, detail_knee, tone_line


def build(s):
    width, height = 64, 64
    beats = width * height // s.build["PIXELS_PER_CLOCK"]
    s.program(width, height)
    scenes = s.scenes("scene")
    frames = [scenes.hdr_texture(height, width) for _ in range(6)]

    def new_context():
        s.set(w00=90, w01=40, w10=70, w11=56, gain_min=-3 * 4096, gain_max=2 * 4096,
              tone=tone_line(0.4, 5.0), detail0=detail_knee(0.5, 0.25), detail1=detail_knee(2.0, 0.0),
              detail2=detail_knee(1.0, 1.5))
        s.check(REG["TONE_BASE"] + 4 * 32)

    def odd_accesses():
        # unmapped addresses read as zero, read-only registers ignore writes
        for addr in (0x004, 0x018, 0x02C, 0x054, 0x07C, 0x184, 0x1FC, 0x244, 0x2C4, 0x344, 0xFFC):
            s.check(addr)
        s.write(REG["FRAME_COUNT"], 0x55)
        s.write(REG["ID"], 0)
        s.write(REG["HIST_BASE"], 9)
        s.check(REG["ID"])
        s.write_lanes(REG["GAIN_LIMIT"], 0x12345678, 0x4)
        s.check(REG["GAIN_LIMIT"])
        s.write(REG["GAIN_LIMIT"], 0x7FFF8000)

    # writes inside frames change only the next frame
    s.frame(frames[0], hooks={3: odd_accesses, 40: new_context})
    s.frame(frames[1], hooks={10: lambda: s.set(width=96, height=64)})
    s.frame(scenes.hdr_texture(64, 96))
    s.drain()
    s.check_results()

    # Writes around the snapshot of a frame start: two clocks before the first beat is presented
    # (taken), four after (not taken) and one in the cycle after the presentation, which may go
    # either way
    s.set(width=64, height=64)
    s.write_at("accept", 2, REG["LUMA_TOP"], 0x00200080, count=beats - 3)
    s.write_at("present", -2, REG["TONE_BASE"] + 4 * 12, 30000, count=beats)
    s.write_at("present", 1, REG["GAIN_LIMIT"], 0x10008000, count=beats)
    s.write_at("present", 4, REG["DETAIL0_BASE"] + 4 * 4, 0, count=beats)
    for image in frames[3:6]:
        s.frame(image)
    s.drain()
    s.check_results()
