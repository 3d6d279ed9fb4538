[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --top stn_dm_regs_props -G PIXELS_PER_CLOCK=2 -G MAX_WIDTH=32 -G MAX_HEIGHT=16 stn_dm_regs.v stn_regs_lut.v stn_apb.v stn_dm_regs_props.sv
prep -top stn_dm_regs_props

[files]
include ../rtl/include
../rtl/units/stn_dm_regs.v
../rtl/common/stn_regs_lut.v
../rtl/common/stn_apb.v
stn_dm_regs_props.sv
