[tasks]
scorr

[options]
mode prove
timeout 600

[engines]
abc scorr; pdr

[script]
read_verilog -I . pgw_wlvl_probe.v
read_verilog -I . pgw_wlvl_codes.v
read_verilog -I . pgw_wlvl.v
read_verilog -I . pgw_wlvl_mut.v
proc
opt_clean
delete -port pgw_wlvl/w:wlvl_prb_rsp_count pgw_wlvl_mut/w:wlvl_prb_rsp_count
opt_clean
miter -equiv -flatten -make_assert pgw_wlvl pgw_wlvl_mut tb_m0073_miter
hierarchy -top tb_m0073_miter
setundef -anyseq
setundef -zero -init

[files]
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_regs.vh
../../../rtl/pgw_wlvl_probe.v
../../../rtl/pgw_wlvl_codes.v
../../../rtl/pgw_wlvl.v
$PGW_EQUIV_PLANT/rtl/pgw_wlvl_mut.v
