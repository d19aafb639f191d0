[tasks]
prove
reads

[options]
mode prove
reads: depth 6

[engines]
prove: smtbmc yices
reads: smtbmc yices

[script]
prove: read_slang -I . pgw_dfi_mux.v pgw_dfi_mux_fv.sv --top pgw_dfi_mux_fv
reads: read_slang -DPGW_FV_READS -I . pgw_dfi_mux.v pgw_dfi_mux_fv.sv --top pgw_dfi_mux_fv
prep -top pgw_dfi_mux_fv

[files]
pgw_dfi_mux_fv.sv
../../rtl/include/pgw_defs.vh
../../rtl/pgw_dfi_mux.v
