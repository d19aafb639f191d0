dv/unit/tb_dly.sv
