[tasks]
all_bmc
all_prove
valid_prove
valid_ram_free
valid_bmc

[options]
all_bmc: mode bmc
all_bmc: depth 20
all_prove: mode prove
valid_prove: mode prove
valid_ram_free: mode prove
valid_ram_free: timeout 900
valid_bmc: mode bmc
valid_bmc: depth 8

[engines]
all_bmc: smtbmc bitwuzla
all_prove: abc scorr; pdr
valid_prove: abc scorr; pdr
valid_ram_free: abc scorr; pdr
valid_bmc: smtbmc bitwuzla

[script]
read_verilog -I . pgw_pat.v
read_verilog -I . pgw_pat_mut.v
all_bmc: read_verilog -I . -formal -D CHECK_ALL M0011_miter.sv
all_prove: read_verilog -I . -formal -D CHECK_ALL M0011_miter.sv
valid_prove: read_verilog -I . -formal M0011_miter.sv
valid_ram_free: read_verilog -I . -formal M0011_miter.sv
valid_bmc: read_verilog -I . -formal M0011_miter.sv
prep -top tb_m0011_miter
all_prove: memory_map
all_prove: setundef -zero -init
valid_prove: memory_map
valid_prove: setundef -zero -init
valid_ram_free: setundef -zero -init

[files]
M0011_miter.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/pgw_pat.v
$PGW_EQUIV_PLANT/rtl/pgw_pat_mut.v
