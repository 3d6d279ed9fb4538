[tasks]
ppc2 proof
ppc4 proof
reach

[options]
proof: mode prove
proof: depth 4
reach: mode cover
reach: depth 12

[engines]
smtbmc bitwuzla

[script]
ppc2: read_slang -I . --top stn_wr_pack_props -G PIXELS_PER_CLOCK=2 -G MAX_WIDTH=256 stn_wr_pack.v stn_wr_pack_props.sv
ppc4: read_slang -I . --top stn_wr_pack_props -G PIXELS_PER_CLOCK=4 -G MAX_WIDTH=256 stn_wr_pack.v stn_wr_pack_props.sv
reach: read_slang -I . --top stn_wr_pack_props -G PIXELS_PER_CLOCK=4 -G MAX_WIDTH=256 stn_wr_pack.v stn_wr_pack_props.sv
prep -top stn_wr_pack_props

[files]
../rtl/include/stn_consts.vh
../rtl/include/stn_defs.vh
../rtl/units/stn_wr_pack.v
stn_wr_pack_props.sv
