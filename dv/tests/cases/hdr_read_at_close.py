import copy

from hdr_scenario import REG, simulate

CLOSE_REGISTERS = [REG["FRAME_COUNT"], REG["FRAME_STATUS"], REG["STAT_LOW_WM"], REG["STAT_SAT"],
                   REG["STAT_FLAGGED"], REG["STATUS"], REG["IRQ_STATUS"]]
OFFSETS = (-1, 0, 1, 2)


def registers(s):
    model = simulate(s)[0]
    return {addr: model.regs.read(addr) for addr in CLOSE_REGISTERS}


def build(s):
    # Each pair carries one read timed on the acceptance of its last output beat. The context
    # closes in the cycle after that edge, so a read completing at +1 or before sees the pair
    # before, and one completing at +2 the new values. Pairs alternate between a dim scene and
    # a bright one that clips HG, LG is moved against HG in some, and odd pairs have a short HG
    # row, so that the register read changes at the close.
    width, height = 16, 8
    s.program(width, height)
    reads = [(addr, offset) for addr in CLOSE_REGISTERS for offset in OFFSETS]
    bright = s.captures(len(reads), height, width, steps=[(0, 2), (2, 0), (0, -2), (-2, 0)],
                        moves=[(0, 0), (2, 2), (0, 4)])
    dim = s.captures(len(reads), height, width, seed="dim", steps=[(2, 0), (-2, 0)], high=3000,
                     moves=[(4, 0), (0, 0), (2, -2)])
    pool = [pair for both in zip(dim, bright) for pair in both]
    for index, (addr, offset) in enumerate(reads):
        s.clear_status()
        before = registers(s)
        before[REG["STATUS"]] = 1  # the pair still open, both ingresses between frames
        s.sync()
        mark = len(s.events)
        for pick in range(len(pool)):
            trial = copy.deepcopy(s)
            hg, lg = pool[(index + pick) % len(pool)]
            options = {"short": {3: 2}} if (index + pick) % 2 else None
            trial.pair(hg, lg, hg_options=options)
            trial.drain()
            after = registers(trial)
            # a short row raises ERROR in IRQ_STATUS before the close
            before[REG["IRQ_STATUS"]] = after[REG["IRQ_STATUS"]] & ~1
            if before[addr] != after[addr]:
                break
        else:
            raise ValueError("no pair changes register 0x%03X" % addr)
        s.pair(hg, lg, hg_options=options)
        s.drain()
        s.read_at("out_end", offset, addr, after[addr] if offset >= 2 else before[addr])
        s.events.insert(mark, s.events.pop())
        s.check_results()
