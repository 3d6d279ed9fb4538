+incdir+rtl/include
+incdir+dv/unit
rtl/common/stn_ram_sp.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
rtl/units/stn_dm_ring_sched.v
rtl/units/stn_dm_ring.v
dv/checkers/stn_dm_ring_chk.sv
dv/checkers/stn_dm_ring_bind.sv
dv/unit/dm_ring/tb_dm_ring.sv
