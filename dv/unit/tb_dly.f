+incdir+dv/unit
dv/unit/tb_dly.sv
