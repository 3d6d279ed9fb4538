[tasks]
reads2 proof
reads3 proof
reads8 proof
reads16 proof
reach3

[options]
proof: mode prove
proof: depth 8
reach3: mode cover
reach3: depth 16

[engines]
smtbmc bitwuzla

[script]
reads2: read_slang -I . --top stn_refrd_ar -G MAX_READS=2 stn_refrd_ar.v stn_refrd_ar_props.sv
reads3: read_slang -I . --top stn_refrd_ar -G MAX_READS=3 stn_refrd_ar.v stn_refrd_ar_props.sv
reads8: read_slang -I . --top stn_refrd_ar -G MAX_READS=8 stn_refrd_ar.v stn_refrd_ar_props.sv
reads16: read_slang -I . --top stn_refrd_ar -G MAX_READS=16 stn_refrd_ar.v stn_refrd_ar_props.sv
reach3: read_slang -I . --top stn_refrd_ar -G MAX_READS=3 stn_refrd_ar.v stn_refrd_ar_props.sv
prep -top stn_refrd_ar

[files]
../rtl/include/stn_consts.vh
../rtl/units/stn_refrd_ar.v
stn_refrd_ar_props.sv
