[tasks]
p4 proof
p2 proof
reach_p4

[options]
proof: mode prove
proof: depth 2
reach_p4: mode cover
reach_p4: depth 44

[engines]
smtbmc bitwuzla

[script]
p4: read_slang -I include --top stn_hdr_ring_props -G PIXELS_PER_CLOCK=4 -G MAX_WIDTH=32 stn_ring_store.v stn_ring_sched.v stn_ram_sp.v stn_hdr_ring_props.sv
p2: read_slang -I include --top stn_hdr_ring_props -G PIXELS_PER_CLOCK=2 -G MAX_WIDTH=32 stn_ring_store.v stn_ring_sched.v stn_ram_sp.v stn_hdr_ring_props.sv
reach_p4: read_slang -I include --top stn_hdr_ring_props -G PIXELS_PER_CLOCK=4 -G MAX_WIDTH=32 stn_ring_store.v stn_ring_sched.v stn_ram_sp.v stn_hdr_ring_props.sv
prep -top stn_hdr_ring_props

[files]
include ../rtl/include
../rtl/common/stn_ring_store.v
../rtl/common/stn_ring_sched.v
../rtl/common/stn_ram_sp.v
stn_hdr_ring_props.sv
