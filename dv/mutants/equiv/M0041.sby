[tasks]
scorr
pdr
lemma

[options]
mode prove
scorr: timeout 1200
pdr: timeout 1200
lemma: timeout 1200
lemma: depth 2

[engines]
scorr: abc scorr; pdr
pdr: abc pdr
lemma: smtbmc bitwuzla

[script]
~lemma: read_verilog -I . pgw_eye_argmax.v
~lemma: read_verilog -I . pgw_eye_argmax_mut.v
~lemma: proc
~lemma: opt_clean
~lemma: miter -equiv -flatten -make_assert pgw_eye_argmax pgw_eye_argmax_mut tb_m0041_miter
~lemma: hierarchy -top tb_m0041_miter
lemma: read_slang -I . pgw_eye_argmax.v pgw_eye_argmax_mut.v M0041_miter.sv --top tb_m0041_miter
lemma: prep -top tb_m0041_miter
lemma: flatten
setundef -anyseq
setundef -zero -init

[files]
M0041_miter.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_regs.vh
../../../rtl/include/pgw_eye.vh
../../../rtl/pgw_eye_argmax.v
$PGW_EQUIV_PLANT/rtl/pgw_eye_argmax_mut.v
