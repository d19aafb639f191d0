+incdir+dv/unit
dv/unit/tb_edge.sv
dv/model/pgw_ref.c
