[tasks]
safe
busy

[options]
mode bmc
safe: depth 16
busy: depth 24

[engines]
smtbmc yices

[script]
safe: read_slang -DPGW_FV_SAFE -I . pgw_dfi_cmd.v pgw_dfi_mux.v pgw_dfi.v pgw_dfi_fv.sv --top pgw_dfi_fv -G NUM_RANK=2
busy: read_slang -DPGW_FV_BUSY -I . pgw_dfi_cmd.v pgw_dfi_mux.v pgw_dfi.v pgw_dfi_fv.sv --top pgw_dfi_fv -G NUM_RANK=2
prep -top pgw_dfi_fv

[files]
pgw_dfi_fv.sv
../../rtl/include/pgw_defs.vh
../../rtl/include/pgw_table.vh
../../rtl/pgw_dfi_cmd.v
../../rtl/pgw_dfi_mux.v
../../rtl/pgw_dfi.v
