+incdir+dv/unit
dv/unit/tb_pat.sv
dv/model/pgw_ref.c
