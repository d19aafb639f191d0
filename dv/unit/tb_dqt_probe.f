+incdir+dv/unit
dv/checkers/pgw_pat_chk.sv
dv/checkers/pgw_dqt_probe_chk.sv
dv/unit/tb_dqt_probe.sv
