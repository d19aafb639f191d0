[tasks]
prove

[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -I . pgw_dfi_mux.v pgw_dfi_mux_fv.sv --top pgw_dfi_mux_fv
prep -top pgw_dfi_mux_fv

[files]
pgw_dfi_mux_fv.sv
../../rtl/include/pgw_defs.vh
../../rtl/pgw_dfi_mux.v
