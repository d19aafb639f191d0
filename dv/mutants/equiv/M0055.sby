[tasks]
pdr

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_verilog -I . pgw_cbt_probe.v
read_verilog -I . pgw_cbt_sweep.v
read_verilog -I . pgw_cbt_sweep_mut.v
read_verilog -I . pgw_cbt.v
rename pgw_cbt pgw_cbt_mut
chtype -map pgw_cbt_sweep pgw_cbt_sweep_mut pgw_cbt_mut
read_verilog -I . pgw_cbt.v
read_verilog -I . -formal M0055_miter.sv
prep -top tb_m0055_miter
flatten
techmap t:$shiftx
setundef -anyseq
setundef -zero -init

[files]
M0055_miter.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_regs.vh
../../../rtl/pgw_cbt_probe.v
../../../rtl/pgw_cbt_sweep.v
../../../rtl/pgw_cbt.v
$PGW_EQUIV_PLANT/rtl/pgw_cbt_sweep_mut.v
