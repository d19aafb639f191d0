dv/models/tb_pkg.sv
dv/models/tb_wl_pkg.sv
dv/models/tb_dq_pkg.sv
dv/models/tb_lpddr4.sv
dv/models/tb_phy.sv
dv/models/tb_clkunit.sv
