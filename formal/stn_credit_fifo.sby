[tasks]
depth3 proof
depth5 proof size5
depth40 proof
hdr40 proof
reach5 size5

[options]
proof: mode prove
proof: depth 2
reach5: mode cover
reach5: depth 16

[engines]
smtbmc bitwuzla

[script]
depth3: read_slang --top stn_credit_fifo_props -G DATA_W=4 -G DEPTH=3 -G MAX_ARRAY_BITS=6 stn_credit_fifo.v stn_credit_fifo_props.sv
size5: read_slang --top stn_credit_fifo_props -G DATA_W=8 -G DEPTH=5 -G MAX_ARRAY_BITS=15 stn_credit_fifo.v stn_credit_fifo_props.sv
depth40: read_slang --top stn_credit_fifo_props -G DATA_W=4 -G DEPTH=40 -G MAX_ARRAY_BITS=80 stn_credit_fifo.v stn_credit_fifo_props.sv
hdr40: read_slang --top stn_credit_fifo_props -G DATA_W=4 -G DEPTH=40 -G MAX_ARRAY_BITS=4096 stn_credit_fifo.v stn_credit_fifo_props.sv
prep -top stn_credit_fifo_props

[files]
../rtl/common/stn_credit_fifo.v
stn_credit_fifo_props.sv
