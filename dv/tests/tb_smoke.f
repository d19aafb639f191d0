dv/tests/tb_smoke.sv
