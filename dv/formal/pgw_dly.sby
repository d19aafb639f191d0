[tasks]
window
limit_dq0
limit_dq7
limit_dq8
limit_dq15
limit_dbi0
limit_dbi1
port

[options]
mode prove

[engines]
abc pdr

[script]
window: read_slang -DPGW_FV_WINDOW -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv
limit_dq0: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=0
limit_dq7: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=7
limit_dq8: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=8
limit_dq15: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=15
limit_dbi0: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=16
limit_dbi1: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=17
port: read_slang -DPGW_FV_PORT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv
prep -top pgw_dly_fv

[files]
pgw_dly_fv.sv
../../rtl/include/pgw_defs.vh
../../rtl/include/pgw_regs.vh
../../rtl/pgw_dly.v
