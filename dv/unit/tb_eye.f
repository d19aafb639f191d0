dv/unit/tb_eye.sv
dv/model/pgw_ref_eye.c
