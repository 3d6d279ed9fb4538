+incdir+rtl/include
+incdir+dv/unit
rtl/common/stn_fifo.v
rtl/units/stn_ingress.v
dv/checkers/stn_ingress_chk.sv
dv/checkers/stn_ingress_bind.sv
dv/unit/ingress/tb_ingress.sv
