+incdir+dv/unit
dv/unit/tb_dly.sv
dv/checkers/pgw_dly_chk.sv
