+incdir+rtl/include
+incdir+dv/unit
rtl/common/stn_fifo.v
rtl/common/stn_ram_sp.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
rtl/units/stn_me_proxy.v
rtl/units/stn_me_ctrl.v
rtl/units/stn_me_sad.v
rtl/units/stn_me_decide.v
rtl/units/stn_me.v
dv/unit/me/tb_me.sv
