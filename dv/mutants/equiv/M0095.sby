[tasks]
pdr

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -I . pgw_dfi_mux.v pgw_dfi_mux_mut.v M0095_miter.sv --top tb_m0095_miter
prep -top tb_m0095_miter
flatten
setundef -anyseq
setundef -zero -init

[files]
M0095_miter.sv
M0095_env.svh
../../../rtl/include/pgw_defs.vh
../../../rtl/pgw_dfi_mux.v
$PGW_EQUIV_PLANT/rtl/pgw_dfi_mux_mut.v
