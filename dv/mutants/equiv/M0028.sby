[tasks]
scorr

[options]
mode prove
timeout 900

[engines]
abc scorr; pdr

[script]
read_verilog -I . pgw_cbt_probe.v
read_verilog -I . pgw_cbt_sweep.v
read_verilog -I . pgw_cbt_issue.v
read_verilog -I . pgw_cbt_mode.v
read_verilog -I . pgw_cbt.v
read_verilog -I . pgw_cbt_mut.v
proc
opt_clean
miter -equiv -flatten -make_assert pgw_cbt pgw_cbt_mut tb_m0028_miter
hierarchy -top tb_m0028_miter
setundef -anyseq
setundef -zero -init

[files]
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_cbt.vh
../../../rtl/pgw_cbt_probe.v
../../../rtl/pgw_cbt_sweep.v
../../../rtl/pgw_cbt_issue.v
../../../rtl/pgw_cbt_mode.v
../../../rtl/pgw_cbt.v
$PGW_EQUIV_PLANT/rtl/pgw_cbt_mut.v
