[tasks]
apb
apb_wait

[options]
mode prove

[engines]
abc pdr

[script]
apb: read_slang -I . pgw_ram_sp.v fakeram_256x64.v pgw_csr_res.v pgw_csr_trk.v pgw_csr_dec.v pgw_csr_table.v pgw_csr_stat.v pgw_csr.v pgw_csr_fv.sv --top pgw_csr_fv
apb_wait: read_slang -DPGW_FV_WAIT -I . pgw_ram_sp.v fakeram_256x64.v pgw_csr_res.v pgw_csr_trk.v pgw_csr_dec.v pgw_csr_table.v pgw_csr_stat.v pgw_csr.v pgw_csr_fv.sv --top pgw_csr_fv
prep -top pgw_csr_fv

[files]
pgw_csr_fv.sv
../../rtl/include/pgw_defs.vh
../../rtl/include/pgw_regs.vh
../../rtl/include/pgw_table.vh
../../rtl/include/pgw_eye.vh
../../rtl/include/pgw_csr_sel.vh
../../rtl/model/fakeram_256x64.v
../../rtl/pgw_ram_sp.v
../../rtl/pgw_csr_res.v
../../rtl/pgw_csr_trk.v
../../rtl/pgw_csr_dec.v
../../rtl/pgw_csr_table.v
../../rtl/pgw_csr_stat.v
../../rtl/pgw_csr.v
