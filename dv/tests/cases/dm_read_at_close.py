import stn_dm_model as dm
from dm_scenario import place_timed, simulate

CLOSE_REGISTERS = [dm.REG_FRAME_COUNT, dm.REG_FRAME_STATUS, dm.REG_STAT_GREEN_H, dm.REG_STAT_GREEN_V,
                   dm.REG_STAT_FLAGGED, dm.REG_STATUS, dm.REG_IRQ_STATUS]
OFFSETS = (-1, 0, 1, 2)


def registers(s, events):
    # Register file of the model, read without the drain the ports-level reads ask for
    model = simulate(s, place_timed(events, 0)[0])[0]
    return {addr: model.regs.read(addr) for addr in CLOSE_REGISTERS}


def build(s):
    # Each frame carries one read timed on the acceptance of its last output beat. The context
    # closes in the cycle after that edge, and a read completing at the close edge (+1) or before
    # still sees the previous frame. Only the read completing at +2 sees the new values.
    # Odd frames have a short row, so FRAME_STATUS and STAT_FLAGGED change at every close.
    width, height = 16, 8
    s.plusargs.update({"sink_stall_pct": 0})
    s.program(width, height)
    reads = [(addr, offset) for addr in CLOSE_REGISTERS for offset in OFFSETS]
    frames = s.color_frames(len(reads), height, width, steps=[(0, 2), (2, 0), (0, -2), (-2, 0)])

    for index, (addr, offset) in enumerate(reads):
        s.clear_status()
        mark = len(s.events)
        s.frame(frames[index], short={3: 2} if index % 2 else None)
        before = registers(s, s.events[:-1])
        before[dm.REG_STATUS] = 1  # the frame still open, the ingress between frames
        s.drain()
        after = registers(s, s.events)
        if before[addr] == after[addr]:
            raise ValueError("frame %d does not change register 0x%03X" % (index, addr))
        s.read_at("out_end", offset, addr, after[addr] if offset >= 2 else before[addr])
        s.events.insert(mark, s.events.pop())
        s.check_results()
