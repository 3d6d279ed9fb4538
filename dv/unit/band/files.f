+incdir+rtl/include
+incdir+dv/unit
rtl/common/stn_fifo.v
rtl/common/stn_ram_sp.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
rtl/units/stn_band_cur.v
rtl/units/stn_band_ref.v
rtl/units/stn_band_rows.v
rtl/units/stn_band_fetch.v
rtl/units/stn_band_mc.v
rtl/units/stn_band_out.v
rtl/units/stn_band.v
dv/unit/band/tb_band.sv
