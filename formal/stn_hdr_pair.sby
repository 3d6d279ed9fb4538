[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --top stn_hdr_pair_props -G MAX_HEIGHT=16 -G WINDOW_MAX=7 stn_hdr_pair.v stn_hdr_pair_stream.v stn_hdr_pair_props.sv
prep -top stn_hdr_pair_props

[files]
include ../rtl/include
../rtl/units/stn_hdr_pair.v
../rtl/units/stn_hdr_pair_stream.v
stn_hdr_pair_props.sv
