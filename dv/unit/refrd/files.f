+incdir+rtl/include
+incdir+dv/unit
rtl/common/stn_fifo.v
rtl/common/stn_ram_sp.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
rtl/units/stn_refrd_ar.v
rtl/units/stn_refrd_unpack.v
rtl/units/stn_refrd.v
dv/unit/refrd/tb_refrd.sv
