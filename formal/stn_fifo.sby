[tasks]
depth2 proof
depth3 proof
depth4 proof size4
depth8 proof
reach4 size4

[options]
proof: mode prove
proof: depth 10
reach4: mode cover
reach4: depth 12

[engines]
smtbmc bitwuzla

[script]
depth2: read_slang -I rtl/include --top stn_fifo_props -G DATA_W=4 -G DEPTH=2 stn_fifo.v stn_fifo_props.sv
depth3: read_slang -I rtl/include --top stn_fifo_props -G DATA_W=4 -G DEPTH=3 stn_fifo.v stn_fifo_props.sv
size4: read_slang -I rtl/include --top stn_fifo_props -G DATA_W=4 -G DEPTH=4 stn_fifo.v stn_fifo_props.sv
depth8: read_slang -I rtl/include --top stn_fifo_props -G DATA_W=4 -G DEPTH=8 stn_fifo.v stn_fifo_props.sv
prep -top stn_fifo_props

[files]
../rtl/common/stn_fifo.v
stn_fifo_props.sv
