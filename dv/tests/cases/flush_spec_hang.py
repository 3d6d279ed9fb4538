import stn_model as m
from gen_case import place_timed, simulate

NEW_BASES = (0x00240000, 0x00280000)
FRAME_REGISTERS = [m.REG_FRAME_COUNT, m.REG_FRAME_STATUS, m.REG_ERR_STATUS, m.REG_IRQ_STATUS,
                   m.REG_STAT_FALLBACK, m.REG_STAT_SAD_CNT, m.REG_STAT_SAD_LO, m.REG_STAT_SAD_HI,
                   m.REG_STAT_SAD_MEAN]
READ_OFFSET = 100
PAUSE_CLOCKS = 3000
SETTLE_CLOCKS = 5000

# The memory traffic of this seed puts the last reference pair of frame 2's fetch in the cycle
# of frame 3's flush. About one seed in twenty does.
FLUSH_IN_PAIR_SEED = 208


def registers(s):
    # Register file of the model after the frames sent so far, read without a drain
    model = simulate(s, place_timed(s.events, 0)[0])[0]
    return {addr: model.regs.read(addr) for addr in FRAME_REGISTERS}


def random_memory(s):
    s.plusargs.update({"ar_stall_pct": 22, "aw_stall_pct": 32, "wr_stall_pct": 7, "r_gap_pct": 18,
                       "rd_lat_min": 1, "rd_lat_max": 278, "b_lat_min": 1, "b_lat_max": 10,
                       "mem_seed": FLUSH_IN_PAIR_SEED})


def check_frame(s):
    # The statistics of the frame just sent, read once it has completed and before the next
    # one can, so the stream keeps running without a drain
    for index, (addr, value) in enumerate(registers(s).items()):
        s.read_at("out_end", READ_OFFSET + 3 * index, addr, value)


def build(s):
    width, height = 36, 24
    random_memory(s)
    # A short watchdog, so that reads left outstanding fail the final drain in seconds
    s.plusargs["watchdog"] = 20000
    s.program(width, height)
    frames = s.moving_frames(10, height, width, [(0, 2), (2, 0), (0, -2)], noise=20)

    def spatial_only():
        s.write(m.REG_CTRL, 0x1)

    def new_bases():
        s.write(m.REG_REF_BASE0_LO, NEW_BASES[0])
        s.write(m.REG_REF_BASE1_LO, NEW_BASES[1])

    # Each setting is written in row 2 of the frame before the one it applies to, well ahead
    # of the timed reads of the frame before that, so the two never meet on the bus
    hooks = {1: {2: spatial_only}, 2: {2: new_bases}}
    for index, image in enumerate(frames):
        if index == 7:
            s.idle(PAUSE_CLOCKS)
            s.write(m.REG_CTRL, 0x3)
        s.frame(image, hooks=hooks.get(index))
        check_frame(s)

    # No frame open and no read outstanding long after the last frame
    s.read_at("out_end", SETTLE_CLOCKS, m.REG_STATUS, 0)
    s.drain()
    s.check_results()
