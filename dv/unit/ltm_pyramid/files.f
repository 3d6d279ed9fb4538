+incdir+rtl/include
rtl/common/stn_ram_sp.v
rtl/common/stn_ltm_log2_rom.v
rtl/units/stn_ltm_luma.v
rtl/units/stn_ltm_reduce.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
dv/unit/ltm_pyramid/tb_ltm_pyramid.sv
