[tasks]
scorr

[options]
mode prove
timeout 1200

[engines]
abc scorr; pdr

[script]
read_verilog -I . pgw_cbt_probe.v
read_verilog -I . pgw_cbt_sweep.v
read_verilog -I . pgw_cbt_sweep_mut.v
proc
opt_clean
miter -equiv -flatten -make_assert pgw_cbt_sweep pgw_cbt_sweep_mut tb_m0200_miter
hierarchy -top tb_m0200_miter
setundef -anyseq
setundef -zero -init

[files]
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/pgw_cbt_probe.v
../../../rtl/pgw_cbt_sweep.v
$PGW_EQUIV_PLANT/rtl/pgw_cbt_sweep_mut.v
