[tasks]
scorr

[options]
mode prove
timeout 600

[engines]
abc scorr; pdr

[script]
read_verilog -I . pgw_wlvl_codes.v
read_verilog -I . pgw_wlvl_codes_mut.v
proc
opt_clean
miter -equiv -flatten -make_assert pgw_wlvl_codes pgw_wlvl_codes_mut tb_m0077_miter
hierarchy -top tb_m0077_miter
setundef -anyseq
setundef -zero -init

[files]
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_regs.vh
../../../rtl/pgw_wlvl_codes.v
$PGW_EQUIV_PLANT/rtl/pgw_wlvl_codes_mut.v
