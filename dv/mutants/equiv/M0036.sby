[tasks]
scorr
pdr
lemma

[options]
mode prove
scorr: timeout 420
pdr: timeout 420
lemma: timeout 1200
lemma: depth 2

[engines]
scorr: abc scorr; pdr
pdr: abc pdr
lemma: smtbmc bitwuzla

[script]
~lemma: read_verilog -I . pgw_eye_filt.v
~lemma: read_verilog -I . pgw_eye_filt_mut.v
~lemma: proc
~lemma: opt_clean
~lemma: miter -equiv -flatten -make_assert pgw_eye_filt pgw_eye_filt_mut tb_m0036_miter
~lemma: hierarchy -top tb_m0036_miter
lemma: read_slang -I . pgw_eye_filt.v pgw_eye_filt_mut.v M0036_miter.sv --top tb_m0036_miter
lemma: prep -top tb_m0036_miter
lemma: flatten
setundef -anyseq
setundef -zero -init

[files]
M0036_miter.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_regs.vh
../../../rtl/include/pgw_eye.vh
../../../rtl/pgw_eye_filt.v
$PGW_EQUIV_PLANT/rtl/pgw_eye_filt_mut.v
