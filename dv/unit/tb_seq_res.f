+incdir+dv/unit
dv/unit/tb_seq_res.sv
dv/checkers/pgw_seq_res_chk.sv
