+incdir+rtl/include
+incdir+dv/unit
rtl/common/stn_ram_sp.v
rtl/common/stn_lut_interp.v
rtl/common/stn_ltm_exp2_rom.v
rtl/units/stn_ltm_collapse.v
rtl/units/stn_ltm_collapse0.v
rtl/units/stn_ltm_gain.v
dv/unit/ltm_collapse/ltm_store_model.sv
dv/unit/ltm_collapse/tb_ltm_collapse.sv
