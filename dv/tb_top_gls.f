+incdir+dv/tb
+incdir+rtl/include
dv/tb/tb_apb.sv
dv/tb/tb_mc.sv
dv/tb/tb_top.sv
-f dv/models.f
dv/checkers/pgw_owed_chk.sv
dv/model/pgw_ref.c
dv/model/pgw_ref_cbt.c
dv/model/pgw_ref_eye.c
dv/model/pgw_ref_trk.c
dv/model/pgw_ref_clk.c
dv/model/pgw_ref_wl.c
dv/model/pgw_ref_dq.c
dv/gls/pgw_top_known_chk.sv
