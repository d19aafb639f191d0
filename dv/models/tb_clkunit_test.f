-f dv/models.f
dv/models/tb_clkunit_test.sv
