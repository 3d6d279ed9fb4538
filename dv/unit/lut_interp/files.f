+incdir+rtl/include
+incdir+dv/unit
rtl/common/stn_lut_interp.v
dv/unit/lut_interp/tb_lut_interp.sv
