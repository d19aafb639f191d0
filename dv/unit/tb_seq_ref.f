+incdir+dv/unit
dv/unit/tb_seq_ref.sv
dv/checkers/pgw_seq_ref_chk.sv
