+incdir+dv/tb
+incdir+rtl/include
dv/tb/tb_apb.sv
dv/tb/tb_mc.sv
dv/tb/tb_top.sv
-f dv/models.f
dv/gls/pgw_top_known_chk.sv
