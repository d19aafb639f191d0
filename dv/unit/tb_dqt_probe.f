+incdir+dv/unit
dv/unit/tb_dqt_probe.sv
