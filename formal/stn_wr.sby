[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top stn_wr_props -G PIXELS_PER_CLOCK=2 -G MAX_WIDTH=256 -G MAX_HEIGHT=64 stn_wr.v stn_fifo.v stn_wr_props.sv
hierarchy -top stn_wr_props
cutpoint -blackbox
prep -top stn_wr_props

[files]
../rtl/include/stn_consts.vh
../rtl/include/stn_defs.vh
../rtl/units/stn_wr.v
../rtl/common/stn_fifo.v
stn_wr_props.sv
