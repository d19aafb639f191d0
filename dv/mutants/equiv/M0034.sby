[tasks]
scorr
pdr
qual

[options]
mode prove
scorr: timeout 480
pdr: timeout 480
qual: timeout 1800

[engines]
scorr: abc scorr; pdr
pdr: abc pdr
qual: abc scorr; pdr

[script]
read_verilog -I . pgw_eye_filt.v
read_verilog -I . pgw_eye_filt_mut.v
scorr: proc
scorr: opt_clean
scorr: miter -equiv -flatten -make_assert pgw_eye_filt pgw_eye_filt_mut tb_m0034_miter
scorr: hierarchy -top tb_m0034_miter
pdr: proc
pdr: opt_clean
pdr: miter -equiv -flatten -make_assert pgw_eye_filt pgw_eye_filt_mut tb_m0034_miter
pdr: hierarchy -top tb_m0034_miter
qual: read_verilog -I . -formal M0034_miter.sv
qual: prep -top tb_m0034_miter
qual: flatten
setundef -anyseq
setundef -zero -init

[files]
M0034_miter.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_regs.vh
../../../rtl/include/pgw_eye.vh
../../../rtl/pgw_eye_filt.v
$PGW_EQUIV_PLANT/rtl/pgw_eye_filt_mut.v
