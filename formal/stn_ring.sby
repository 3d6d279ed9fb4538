[tasks]
interp_w1 proof
interp_w2 proof
raw_w1 proof
raw_w3 proof
lead_w1 proof
lead_w2 proof
reach_interp_w2
reach_lead_w1

[options]
proof: mode prove
proof: depth 4
reach_interp_w2: mode cover
reach_interp_w2: depth 48
reach_lead_w1: mode cover
reach_lead_w1: depth 48

[engines]
smtbmc bitwuzla

[script]
interp_w1: read_slang -I include --top stn_ring_props -G ROWS=5 -G HALF=1 -G EXT_ALLOC=1 -G WORD_BEATS=1 stn_ring.v stn_ring_store.v stn_ring_sched.v stn_ram_sp.v stn_ring_props.sv
interp_w2: read_slang -I include --top stn_ring_props -G ROWS=5 -G HALF=1 -G EXT_ALLOC=1 -G WORD_BEATS=2 stn_ring.v stn_ring_store.v stn_ring_sched.v stn_ram_sp.v stn_ring_props.sv
raw_w1: read_slang -I include --top stn_ring_props -G ROWS=8 -G HALF=2 -G EXT_ALLOC=0 -G WORD_BEATS=1 stn_ring.v stn_ring_store.v stn_ring_sched.v stn_ram_sp.v stn_ring_props.sv
raw_w3: read_slang -I include --top stn_ring_props -G ROWS=8 -G HALF=2 -G EXT_ALLOC=0 -G WORD_BEATS=3 stn_ring.v stn_ring_store.v stn_ring_sched.v stn_ram_sp.v stn_ring_props.sv
reach_interp_w2: read_slang -I include --top stn_ring_props -G PIXELS_PER_CLOCK=4 -G ROWS=5 -G HALF=1 -G EXT_ALLOC=1 -G WORD_BEATS=2 stn_ring.v stn_ring_store.v stn_ring_sched.v stn_ram_sp.v stn_ring_props.sv
lead_w1: read_slang -I include --top stn_ring_props -G ROWS=6 -G HALF=1 -G LEAD=3 -G EXT_ALLOC=0 -G WORD_BEATS=1 stn_ring.v stn_ring_store.v stn_ring_sched.v stn_ram_sp.v stn_ring_props.sv
lead_w2: read_slang -I include --top stn_ring_props -G ROWS=6 -G HALF=1 -G LEAD=3 -G EXT_ALLOC=1 -G WORD_BEATS=2 stn_ring.v stn_ring_store.v stn_ring_sched.v stn_ram_sp.v stn_ring_props.sv
reach_lead_w1: read_slang -I include --top stn_ring_props -G PIXELS_PER_CLOCK=4 -G ROWS=6 -G HALF=1 -G LEAD=3 -G EXT_ALLOC=0 -G WORD_BEATS=1 stn_ring.v stn_ring_store.v stn_ring_sched.v stn_ram_sp.v stn_ring_props.sv
prep -top stn_ring_props

[files]
include ../rtl/include
../rtl/common/stn_ring.v
../rtl/common/stn_ring_store.v
../rtl/common/stn_ring_sched.v
../rtl/common/stn_ram_sp.v
stn_ring_props.sv
