+incdir+dv/unit
dv/unit/tb_eye.sv
dv/checkers/pgw_eye_chk.sv
dv/model/pgw_ref_eye.c
