dv/tests/tb_ram_sp.sv
