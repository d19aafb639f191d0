[tasks]
lemma

[options]
mode prove
depth 2
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -I . pgw_eye.v pgw_eye_mut.v pgw_eye_filt.v pgw_eye_argmax.v pgw_ram_sp.v M0046_stubs.v eye_miter.sv --top tb_eye_miter
prep -top tb_eye_miter
flatten
setundef -undriven -anyseq
setundef -zero -init

[files]
eye_miter.sv
M0046_stubs.v
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_regs.vh
../../../rtl/include/pgw_eye.vh
../../../rtl/pgw_eye.v
../../../rtl/pgw_eye_filt.v
../../../rtl/pgw_eye_argmax.v
../../../rtl/pgw_ram_sp.v
$PGW_EQUIV_PLANT/rtl/pgw_eye_mut.v
