[tasks]
scorr
pdr
pdr_long

[options]
mode prove
scorr: timeout 600
pdr: timeout 600
pdr_long: timeout 2400

[engines]
scorr: abc scorr; pdr
pdr: abc pdr
pdr_long: abc pdr

[script]
read_verilog -I . pgw_dfi_cmd.v
read_verilog -I . pgw_dfi_mux.v
read_verilog -I . pgw_dfi.v
read_verilog -I . pgw_dfi_mut.v
proc
opt_clean
miter -equiv -flatten -make_assert pgw_dfi pgw_dfi_mut tb_m0094_miter
hierarchy -top tb_m0094_miter
techmap t:$shiftx
setundef -anyseq
setundef -zero -init

[files]
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/pgw_dfi_cmd.v
../../../rtl/pgw_dfi_mux.v
../../../rtl/pgw_dfi.v
$PGW_EQUIV_PLANT/rtl/pgw_dfi_mut.v
