[tasks]
scorr
pdr

[options]
mode prove
scorr: timeout 420
pdr: timeout 420

[engines]
scorr: abc scorr; pdr
pdr: abc pdr

[script]
read_verilog -I . pgw_eye_filt.v
read_verilog -I . pgw_eye_filt_mut.v
proc
opt_clean
miter -equiv -flatten -make_assert pgw_eye_filt pgw_eye_filt_mut tb_m0036_miter
hierarchy -top tb_m0036_miter
setundef -anyseq
setundef -zero -init

[files]
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_regs.vh
../../../rtl/include/pgw_eye.vh
../../../rtl/pgw_eye_filt.v
$PGW_EQUIV_PLANT/rtl/pgw_eye_filt_mut.v
