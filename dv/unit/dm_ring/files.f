+incdir+rtl/include
+incdir+dv/unit
rtl/common/stn_ram_sp.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
rtl/common/stn_ring_store.v
rtl/common/stn_ring_sched.v
rtl/common/stn_ring.v
dv/checkers/stn_dm_ring_chk.sv
dv/checkers/stn_dm_ring_bind.sv
dv/checkers/stn_dm_ring_port_chk.sv
dv/checkers/stn_dm_ram_chk.sv
dv/unit/dm_ring/bind.sv
dv/unit/dm_ring/tb_dm_ring.sv
