+incdir+dv/unit
dv/unit/tb_edge.sv
dv/checkers/pgw_edge_chk.sv
dv/model/pgw_ref.c
